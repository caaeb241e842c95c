// tb_biu: unit test of wk_biu's Debug Module paths (doc/biu.rst, Debug Module window and system
// bus access), with the bus-interface checker bound. Three requesters run at once with random
// addresses and timing, each keeping one access outstanding as its unit does: the LSU's device
// port (reads and writes, a third of them in the Debug Module's window), the Debug Module's
// system bus access (reads and writes anywhere, the window's addresses included) and the
// I-cache's two MSHRs (line reads, a third in the window). A Debug Module model answers the
// window ports (device response one to three cycles after the handshake, a line's four beats
// in the four cycles after it, random ready); an AXI slave model on the core side of the
// crossing answers AR and AW with random delays and order across IDs, SLVERR or DECERR by
// address. Every response is checked against the request that caused it: device and system
// bus read data from the byte lanes of the address, the AXI response of a system bus access,
// each write's address, size, strobes and data on AXI or at the window, the I-cache beats'
// MSHR, quarter order (critical first), data and last flag, and that each access reached
// the window or AXI as its address says. The test fails below a minimum count of each kind.
module tb_biu;
  import wk_pkg::*;
  import wk_dbg_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NWalk = wk_cfg_pkg::WALKERS;
  localparam int unsigned Cycles = 60000;
  localparam int unsigned MinEach = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // ---- DUT ports ----------------------------------------------------------------------------
  logic ic_valid;
  logic ic_ready;
  wk_line_rd_req_t ic_req;
  logic ic_beat_valid;
  wk_line_rd_beat_t ic_beat;
  logic dev_valid;
  logic dev_ready;
  wk_dev_req_t dev_req;
  logic dev_rsp_valid;
  wk_dev_rsp_t dev_rsp;
  logic wdev_valid;
  logic wdev_ready;
  wk_dev_req_t wdev_req;
  logic wdev_rsp_valid;
  wk_dev_rsp_t wdev_rsp;
  logic wline_valid;
  logic wline_ready;
  wk_line_rd_req_t wline_req;
  logic wline_beat_valid;
  wk_line_rd_beat_t wline_beat;
  logic sba_valid;
  logic sba_ready;
  wk_dev_req_t sba_req;
  logic sba_rsp_valid;
  wk_sba_rsp_t sba_rsp;
  logic aw_valid;
  logic aw_ready;
  wk_axi_ax_t aw;
  logic w_valid;
  logic w_ready;
  wk_axi_w_t w;
  logic b_valid;
  logic b_ready;
  wk_axi_b_t b;
  logic ar_valid;
  logic ar_ready;
  wk_axi_ax_t ar;
  logic r_valid;
  logic r_ready;
  wk_axi_r_t r;
  logic idle;

  wk_biu #(
      .N_WALK(NWalk)
  ) u_dut (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .core_reset_i                (1'b0),
      .ic_biu_rd_valid_i           (ic_valid),
      .ic_biu_rd_ready_o           (ic_ready),
      .ic_biu_rd_req_i             (ic_req),
      .biu_ic_rd_valid_o           (ic_beat_valid),
      .biu_ic_rd_beat_o            (ic_beat),
      .dc_biu_rd_valid_i           (1'b0),
      .dc_biu_rd_ready_o           (),
      .dc_biu_rd_req_i             ('0),
      .biu_dc_rd_valid_o           (),
      .biu_dc_rd_beat_o            (),
      .dc_biu_wr_valid_i           (1'b0),
      .dc_biu_wr_ready_o           (),
      .dc_biu_wr_req_i             ('0),
      .biu_dc_wr_valid_o           (),
      .biu_dc_wr_rsp_o             (),
      .dc_biu_dev_valid_i          (dev_valid),
      .dc_biu_dev_ready_o          (dev_ready),
      .dc_biu_dev_req_i            (dev_req),
      .biu_dc_dev_valid_o          (dev_rsp_valid),
      .biu_dc_dev_rsp_o            (dev_rsp),
      .mmu_biu_walk_valid_i        ('0),
      .mmu_biu_walk_ready_o        (),
      .mmu_biu_walk_paddr_i        ('0),
      .biu_mmu_walk_valid_o        (),
      .biu_mmu_walk_rsp_o          (),
      .biu_dm_win_dev_valid_o      (wdev_valid),
      .dm_biu_win_dev_ready_i      (wdev_ready),
      .biu_dm_win_dev_req_o        (wdev_req),
      .dm_biu_win_dev_rsp_valid_i  (wdev_rsp_valid),
      .dm_biu_win_dev_rsp_i        (wdev_rsp),
      .biu_dm_win_line_valid_o     (wline_valid),
      .dm_biu_win_line_ready_i     (wline_ready),
      .biu_dm_win_line_req_o       (wline_req),
      .dm_biu_win_line_beat_valid_i(wline_beat_valid),
      .dm_biu_win_line_beat_i      (wline_beat),
      .dm_biu_sba_valid_i          (sba_valid),
      .biu_dm_sba_ready_o          (sba_ready),
      .dm_biu_sba_req_i            (sba_req),
      .biu_dm_sba_valid_o          (sba_rsp_valid),
      .biu_dm_sba_rsp_o            (sba_rsp),
      .pmu_biu_sba_hold_i          (1'b0),
      .biu_csr_buserr_valid_o      (),
      .biu_csr_buserr_resp_o       (),
      .biu_csr_buserr_id_o         (),
      .biu_csr_buserr_addr_o       (),
      .biu_pmu_idle_o              (idle),
      .biu_axi_aw_valid_o          (aw_valid),
      .axi_biu_aw_ready_i          (aw_ready),
      .biu_axi_aw_o                (aw),
      .biu_axi_w_valid_o           (w_valid),
      .axi_biu_w_ready_i           (w_ready),
      .biu_axi_w_o                 (w),
      .axi_biu_b_valid_i           (b_valid),
      .biu_axi_b_ready_o           (b_ready),
      .axi_biu_b_i                 (b),
      .biu_axi_ar_valid_o          (ar_valid),
      .axi_biu_ar_ready_i          (ar_ready),
      .biu_axi_ar_o                (ar),
      .axi_biu_r_valid_i           (r_valid),
      .biu_axi_r_ready_o           (r_ready),
      .axi_biu_r_i                 (r)
  );

  // ---- Memory contents, answers and errors by address (the test's own rules) ----------------
  function automatic logic [63:0] mem64(logic [55:0] a);  // the 8 bytes at a & ~7
    logic [55:0] d;
    d = {a[55:3], 3'b000};
    return {d[31:0] ^ 32'h5A5A_C3C3, ~d[31:0]} ^ {8{d[10:3]}};
  endfunction
  function automatic logic [127:0] mem128(logic [55:0] a);
    return {mem64({a[55:4], 4'h8}), mem64({a[55:4], 4'h0})};
  endfunction
  function automatic logic [63:0] win64(logic [55:0] a);  // the Debug Module's window
    return ~mem64(a) ^ 64'hD0D0_0000_0000_D0D0;
  endfunction
  function automatic logic [1:0] resp_of(logic [55:0] a);
    if (a[55:12] == 44'h0000_0F00_0) return AXI_RESP_SLVERR;
    if (a[55:12] == 44'h0000_0F01_0) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction
  function automatic logic [63:0] size_mask(logic [1:0] size);
    return (size == 2'd3) ? '1 : ((64'd1 << (8 << size)) - 64'd1);
  endfunction

  // Random address: in the window, in an error page, or in memory; aligned to size.
  function automatic logic [55:0] rand_addr(logic [1:0] size, int unsigned win_pct);
    logic [55:0] a;
    int unsigned k;
    k = $urandom_range(99);
    if (k < win_pct) a = 56'($urandom_range(32'hFFF));
    else if (k < win_pct + 8) a = {44'h0000_0F00_0, 12'($urandom)};
    else if (k < win_pct + 16) a = {44'h0000_0F01_0, 12'($urandom)};
    else a = 56'h8000_0000 + 56'($urandom_range(32'hFFFFF));
    return a & ~((56'd1 << size) - 56'd1);
  endfunction

  int unsigned n_dev_rd_axi = 0;
  int unsigned n_dev_wr_axi = 0;
  int unsigned n_dev_rd_win = 0;
  int unsigned n_dev_wr_win = 0;
  int unsigned n_sba_rd = 0;
  int unsigned n_sba_wr = 0;
  int unsigned n_line_axi = 0;
  int unsigned n_line_win = 0;
  int unsigned errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors < 10) $display("[biu tb] ERROR %0t: %s", $time, msg);
  endfunction

  // ---- LSU device port ----------------------------------------------------------------------
  logic dev_out_q;  // an access was taken, its response is awaited
  wk_dev_req_t dev_cur_q;
  logic dev_win_q;  // ... it was handed to the window
  logic dev_axi_q;  // ... it left on AXI

  always @(posedge clk) begin
    if (!rst_n) begin
      dev_valid <= 1'b0;
      dev_out_q <= 1'b0;
    end else begin
      if (dev_valid && dev_ready) begin
        dev_valid <= 1'b0;
        dev_out_q <= 1'b1;
        dev_cur_q <= dev_req;
      end else if (!dev_valid && !dev_out_q && $urandom_range(3) == 0) begin
        dev_req.we <= 1'($urandom);
        dev_req.size = 2'($urandom);
        dev_req.paddr <= rand_addr(dev_req.size, 33);
        dev_req.wdata <= {$urandom, $urandom};
        dev_req.priv <= 1'($urandom);
        dev_valid <= 1'b1;
      end
      if (dev_rsp_valid) begin
        if (!dev_out_q) fail("device response without an access");
        dev_out_q <= 1'b0;
        if (dbg_window(dev_cur_q.paddr[55:12])) begin
          if (!dev_win_q) fail("window device access answered but never sent to the window");
          if (dev_rsp.err != dev_cur_q.paddr[3]) fail("window device response error flag");
          if (!dev_cur_q.we && (dev_rsp.rdata != win64(dev_cur_q.paddr)))
            fail($sformatf("window read %h: %h", dev_cur_q.paddr, dev_rsp.rdata));
          if (dev_cur_q.we) n_dev_wr_win++;
          else n_dev_rd_win++;
        end else begin
          if (!dev_axi_q) fail("device access answered but never sent to AXI");
          if (dev_rsp.err != (resp_of(dev_cur_q.paddr) != AXI_RESP_OKAY))
            fail("device response error flag");
          if (!dev_cur_q.we && ((dev_rsp.rdata & size_mask(
                  dev_cur_q.size
              )) != (64'(mem128(
                  dev_cur_q.paddr
              ) >> (8 * dev_cur_q.paddr[3:0])) & size_mask(
                  dev_cur_q.size
              ))))
            fail($sformatf("device read %h: %h", dev_cur_q.paddr, dev_rsp.rdata));
          if (dev_cur_q.we) n_dev_wr_axi++;
          else n_dev_rd_axi++;
        end
      end
    end
  end

  // ---- Debug Module's system bus access -----------------------------------------------------
  logic sba_out_q;
  wk_dev_req_t sba_cur_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      sba_valid <= 1'b0;
      sba_out_q <= 1'b0;
    end else begin
      if (sba_valid && sba_ready) begin
        sba_valid <= 1'b0;
        sba_out_q <= 1'b1;
        sba_cur_q <= sba_req;
      end else if (!sba_valid && !sba_out_q && $urandom_range(2) == 0) begin
        sba_req.we <= 1'($urandom);
        sba_req.size = 2'($urandom);
        sba_req.paddr <= rand_addr(sba_req.size, 20);
        sba_req.wdata <= {$urandom, $urandom};
        sba_req.priv <= 1'b1;
        sba_valid <= 1'b1;
      end
      if (sba_rsp_valid) begin
        if (!sba_out_q) fail("system bus response without an access");
        sba_out_q <= 1'b0;
        if (sba_rsp.resp != resp_of(sba_cur_q.paddr)) fail("system bus response code");
        if (!sba_cur_q.we && ((sba_rsp.rdata & size_mask(
                sba_cur_q.size
            )) != (64'(mem128(
                sba_cur_q.paddr
            ) >> (8 * sba_cur_q.paddr[3:0])) & size_mask(
                sba_cur_q.size
            ))))
          fail($sformatf("system bus read %h: %h", sba_cur_q.paddr, sba_rsp.rdata));
        if (sba_cur_q.we) n_sba_wr++;
        else n_sba_rd++;
      end
    end
  end

  // ---- I-cache: two MSHRs, each one line outstanding; one request register ----------------
  logic [1:0] ic_busy_q;  // MSHR m awaits beats
  logic [1:0][55:0] ic_addr_q;
  logic [1:0][2:0] ic_nbeat_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ic_valid  <= 1'b0;
      ic_busy_q <= '0;
    end else begin
      if (ic_valid && ic_ready) begin
        ic_valid <= 1'b0;
        ic_busy_q[ic_req.mshr[0]] <= 1'b1;
        ic_addr_q[ic_req.mshr[0]] <= ic_req.paddr;
        ic_nbeat_q[ic_req.mshr[0]] <= '0;
      end else if (!ic_valid && $urandom_range(3) == 0) begin
        for (int m = 0; m < 2; m++) begin
          if (!ic_busy_q[m] && !ic_valid) begin
            ic_req.mshr <= 2'(m);
            ic_req.paddr <= rand_addr(2'd1, 35);
            ic_req.instr <= 1'b1;
            ic_req.priv <= 1'b1;
            ic_valid <= 1'b1;
          end
        end
      end
      if (ic_beat_valid) begin
        automatic int m = int'(ic_beat.mshr);
        automatic logic [55:0] a = ic_addr_q[m];
        automatic logic [1:0] q = 2'(a[5:4] + 2'(ic_nbeat_q[m]));
        automatic logic win = dbg_window(a[55:12]);
        if (ic_beat.mshr > 2'd1 || !ic_busy_q[m]) fail("I-cache beat for an idle MSHR");
        if (ic_beat.beat != q)
          fail($sformatf("I-cache beat quarter %0d, expected %0d", ic_beat.beat, q));
        if (ic_beat.data != (win ? {win64(
                {a[55:6], q, 4'h8}
            ), win64(
                {a[55:6], q, 4'h0}
            )} : mem128(
                {a[55:6], q, 4'h0}
            )))
          fail($sformatf("I-cache beat data of line %h quarter %0d", a, q));
        if (ic_beat.err != (!win && resp_of(a) != AXI_RESP_OKAY)) fail("I-cache beat error");
        if (ic_beat.last != (ic_nbeat_q[m] == 3'd3)) fail("I-cache beat last flag");
        ic_nbeat_q[m] <= ic_nbeat_q[m] + 3'd1;
        if (ic_beat.last) begin
          ic_busy_q[m] <= 1'b0;
          if (win) n_line_win++;
          else n_line_axi++;
        end
      end
    end
  end

  // ---- Debug Module model: the window ports --------------------------------------------------
  int unsigned wdev_wait;
  int unsigned wline_left;
  logic [55:0] wline_addr;
  logic [1:0] wline_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdev_ready <= 1'b0;
      wdev_rsp_valid <= 1'b0;
      wdev_wait = 0;
      wline_ready <= 1'b0;
      wline_beat_valid <= 1'b0;
      wline_left = 0;
      dev_win_q <= 1'b0;
    end else begin
      wdev_ready <= $urandom_range(2) != 0;
      wdev_rsp_valid <= 1'b0;
      if (wdev_valid && wdev_ready) begin
        if (wdev_req != dev_req) fail("window device request differs from the LSU's");
        if (!dbg_window(wdev_req.paddr[55:12])) fail("device access outside the window");
        wdev_wait = $urandom_range(1, 3);
        dev_win_q <= 1'b1;
        wdev_rsp.err <= wdev_req.paddr[3];
        wdev_rsp.rdata <= wdev_req.we ? 64'd0 : win64(wdev_req.paddr);
      end else if (wdev_wait > 0) begin
        wdev_wait--;
        if (wdev_wait == 0) wdev_rsp_valid <= 1'b1;
      end
      if (dev_rsp_valid) dev_win_q <= 1'b0;

      wline_ready <= ($urandom_range(2) != 0) && (wline_left == 0);
      wline_beat_valid <= 1'b0;
      if (wline_valid && wline_ready) begin
        if (wline_left != 0) fail("second window line read while one is outstanding");
        if (!dbg_window(wline_req.paddr[55:12])) fail("line read outside the window");
        wline_addr = wline_req.paddr;
        wline_q = wline_req.paddr[5:4];
        wline_left = 4;
      end else if (wline_left > 0) begin
        wline_beat_valid <= 1'b1;
        wline_beat.mshr <= 2'd3;  // the bus interface gives the beats their MSHR
        wline_beat.beat <= wline_q;
        wline_beat.data <= {
          win64({wline_addr[55:6], wline_q, 4'h8}), win64({wline_addr[55:6], wline_q, 4'h0})
        };
        wline_beat.err <= 1'b0;
        wline_beat.last <= (wline_left == 1);
        wline_q = wline_q + 2'd1;
        wline_left--;
      end
    end
  end

  // ---- AXI slave model (core side of the crossing) -----------------------------------------
  typedef struct {
    wk_axi_ax_t  ax;
    int unsigned delay;
    int unsigned beat;
  } rd_t;
  rd_t rd_q[$];
  wk_axi_ax_t aw_q[$];
  wk_axi_ax_t wr_done_q[$];  // writes whose data has arrived, awaiting B
  int unsigned b_delay;

  // Expected single-beat write of an ID: the requester's payload when AW leaves.
  function automatic void check_write(wk_axi_ax_t a, wk_axi_w_t wb);
    wk_dev_req_t e;
    logic [15:0] strb;
    if (a.id == AXI_WID_DEV) e = dev_req;
    else if (a.id == AXI_WID_SBA) e = sba_req;
    else begin
      fail($sformatf("write with ID %0d", a.id));
      return;
    end
    strb = 16'(((17'd1 << (1 << e.size)) - 17'd1) << e.paddr[3:0]);
    if (a.addr != e.paddr || a.size != {1'b0, e.size} || a.len != 0)
      fail($sformatf(
           "AW ID %0d addr %h size %0d, expected %h %0d", a.id, a.addr, a.size, e.paddr, e.size));
    if (wb.strb != strb || !wb.last) fail("W strobes or last");
    for (int i = 0; i < 16; i++) begin
      if (strb[i] && wb.data[8*i+:8] != e.wdata[8*(i-int'(e.paddr[3:0]))+:8])
        fail($sformatf("W data byte %0d of ID %0d", i, a.id));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      r_valid  <= 1'b0;
      b_valid  <= 1'b0;
      rd_q.delete();
      aw_q.delete();
      wr_done_q.delete();
      dev_axi_q <= 1'b0;
      b_delay = 0;
    end else begin
      ar_ready <= $urandom_range(3) != 0;
      aw_ready <= $urandom_range(3) != 0;
      if (dev_rsp_valid) dev_axi_q <= 1'b0;
      if (ar_valid && ar_ready) begin
        automatic rd_t t;
        t.ax = ar;
        t.delay = $urandom_range(2, 12);
        t.beat = 0;
        rd_q.push_back(t);
        if (ar.id == AXI_RID_DEV) dev_axi_q <= 1'b1;
        if (ar.id == AXI_RID_DEV && ar.addr != dev_req.paddr) fail("AR device address");
        if (ar.id == AXI_RID_SBA && ar.addr != sba_req.paddr) fail("AR system bus address");
        if ((ar.id == AXI_RID_DEV || ar.id == AXI_RID_SBA) && ar.cache != AXI_CACHE_DEVICE)
          fail("AR cache attribute of a single-beat access");
      end
      if (aw_valid && aw_ready) begin
        aw_q.push_back(aw);
        if (aw.id == AXI_WID_DEV) dev_axi_q <= 1'b1;
      end
      if (w_valid && w_ready) begin
        if (aw_q.size() == 0) fail("W before its AW");
        else begin
          check_write(aw_q[0], w);
          wr_done_q.push_back(aw_q.pop_front());
        end
      end
      // W only after its AW (as the crossing's FIFOs order them in the core)
      w_ready <= ($urandom_range(3) != 0) && (aw_q.size() > 0);
      // R: one beat of a random ready transaction per cycle, held until taken
      if (r_valid && r_ready) r_valid <= 1'b0;
      if (!r_valid || r_ready) begin
        foreach (rd_q[i]) if (rd_q[i].delay > 0) rd_q[i].delay--;
        for (int i = 0; i < rd_q.size(); i++) begin
          if (rd_q[i].delay == 0 && $urandom_range(1) == 0) begin
            automatic logic [55:0] a = rd_q[i].ax.addr;
            automatic logic [ 1:0] q = 2'(a[5:4] + 2'(rd_q[i].beat));
            r_valid <= 1'b1;
            r.id <= rd_q[i].ax.id;
            r.resp <= wk_axi_resp_e'(resp_of(a));
            r.data <= (rd_q[i].ax.len == 0) ? mem128(a) : mem128({a[55:6], q, 4'h0});
            r.last <= (rd_q[i].beat == int'(rd_q[i].ax.len));
            rd_q[i].beat++;
            if (rd_q[i].beat > int'(rd_q[i].ax.len)) rd_q.delete(i);
            break;
          end
        end
      end
      // B
      b_valid <= 1'b0;
      if (wr_done_q.size() > 0) begin
        if (b_delay == 0) b_delay = $urandom_range(1, 6);
        else begin
          b_delay--;
          if (b_delay == 0) begin
            b_valid <= 1'b1;
            b.id <= wr_done_q[0].id;
            b.resp <= wk_axi_resp_e'(resp_of(wr_done_q[0].addr));
            void'(wr_done_q.pop_front());
          end
        end
      end
    end
  end

  // ---- Run ---------------------------------------------------------------------------------
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("[biu tb] device reads %0d AXI %0d window, writes %0d AXI %0d window", n_dev_rd_axi,
             n_dev_rd_win, n_dev_wr_axi, n_dev_wr_win);
    $display("[biu tb] system bus reads %0d, writes %0d; line reads %0d AXI %0d window", n_sba_rd,
             n_sba_wr, n_line_axi, n_line_win);
    if (n_dev_rd_axi < MinEach || n_dev_rd_win < MinEach || n_dev_wr_axi < MinEach
        || n_dev_wr_win < MinEach || n_sba_rd < MinEach || n_sba_wr < MinEach
        || n_line_axi < MinEach || n_line_win < MinEach)
      fail("fewer accesses of some kind than the test needs");
    if (errors == 0) begin
      $display("[biu tb] TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "[biu tb] TEST FAILED: %0d errors", errors);
    end
  end

endmodule
