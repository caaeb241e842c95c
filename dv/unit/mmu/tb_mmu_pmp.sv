// tb_mmu_pmp: unit test of the PMP decode (wk_pmp) and check port (wk_pmp_check) against the
// byte-wise reference model of tb_mmu_pmp_model.svh. Each of +configs=N random configurations
// (legal pmpcfg bytes: W only with R, as the CSR file's WARL rule stores them) is biased to the
// hard cases: TOR with pmpaddr[i-1] >= pmpaddr[i], entry 0 TOR from address 0, NAPOT of every
// size up to the whole address space, NA4, entries placed on each other's bounds (overlaps),
// locked entries. Each configuration is registered by wk_pmp, then +addrs=N addresses near the
// entries' bounds (and a few anywhere) are checked with every size (1, 2, 4, 8 aligned), kind
// and privilege. A mismatch prints the configuration, the access, expected and got. The test
// fails on any mismatch, or when a decision case (partial match, no match in M and in S/U,
// unlocked M match, permission decision, whole-space NAPOT, inverted TOR) was never reached.
module tb_mmu_pmp;

  import wk_pkg::*;
  import wk_mmu_pkg::*;

  localparam int unsigned Regions = wk_cfg_pkg::PMP_REGIONS;

  `include "tb_mmu_pmp_model.svh"

  if (Regions != ModelEntries) begin : g_bad_regions
    $error("tb_mmu_pmp: the model has %0d entries, the design %0d", ModelEntries, Regions);
  end

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic           [Regions-1:0][           7:0] cfg;
  logic           [Regions-1:0][PMP_WORD_W-1:0] addr;
  wk_pmp_region_t [Regions-1:0]                 region;
  wk_paddr_t                                    paddr;
  logic           [        1:0]                 size;
  wk_acc_kind_e                                 kind;
  wk_priv_e                                     priv;
  logic                                         ok;

  wk_pmp #(
      .REGIONS(Regions)
  ) u_pmp (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (cfg),
      .addr_i  (addr),
      .region_o(region)
  );

  wk_pmp_check #(
      .REGIONS(Regions)
  ) u_check (
      .region_i(region),
      .paddr_i (paddr),
      .size_i  (size),
      .kind_i  (kind),
      .priv_i  (priv),
      .ok_o    (ok)
  );

  localparam longint unsigned WordMask = (64'd1 << ModelWordW) - 1;
  localparam longint unsigned AddrMask = (64'd1 << PADDR_W) - 1;

  int unsigned n_configs;
  int unsigned n_addrs;
  longint unsigned checks = 0;
  longint unsigned errors = 0;
  longint unsigned why_count[WHY_N];
  longint unsigned whole_space = 0;  // checks decided by a whole-space NAPOT entry
  longint unsigned tor_inverted = 0;  // configurations with an empty TOR (lower >= upper)
  longint unsigned tor_zero = 0;  // configurations with entry 0 TOR
  longint unsigned locked_m = 0;  // M-mode checks decided by a locked entry
  pmp_model_cfg_t mc;

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  // A word address: near 0, near the top of the space, or anywhere
  function automatic longint unsigned random_word();
    case ($urandom_range(
        5
    ))
      0: return longint'($urandom_range(63));
      1: return WordMask - longint'($urandom_range(63));
      2: return rand64() & ((64'd1 << $urandom_range(ModelWordW, 1)) - 1);
      default: return rand64() & WordMask;
    endcase
  endfunction

  // Random legal configuration biased to the hard cases
  function automatic void random_config();
    for (int unsigned i = 0; i < ModelEntries; i++) begin
      logic [7:0] c = '0;
      logic [1:0] a;
      int unsigned pick = $urandom_range(99);
      longint unsigned w;
      int unsigned k;
      if (i == 0) a = (pick < 40) ? 2'd1 : (pick < 55) ? 2'd0 : (pick < 70) ? 2'd2 : 2'd3;
      else a = (pick < 15) ? 2'd0 : (pick < 45) ? 2'd1 : (pick < 60) ? 2'd2 : 2'd3;
      c[0] = 1'($urandom_range(1));
      c[1] = 1'($urandom_range(1)) & c[0];  // WARL: W = 1 with R = 0 stores W = 0
      c[2] = 1'($urandom_range(1));
      c[4:3] = a;
      c[7] = ($urandom_range(3) == 0);
      mc.cfg[i] = c;
      // Address: related to the entry below (overlaps, inverted TOR) or random
      w = (i == 0) ? random_word() : mc.addr[i-1];
      case ($urandom_range(
          7
      ))
        0: w = w;  // equal to the entry below: empty TOR, shared bound
        1: w = (w - longint'($urandom_range(16))) & WordMask;  // below: inverted TOR
        2: w = (w + longint'($urandom_range(16))) & WordMask;
        3: w = (w + (64'd1 << $urandom_range(ModelWordW - 1))) & WordMask;
        default: w = random_word();
      endcase
      if (a == 2'd3) begin
        // NAPOT of 2^(k+3) bytes, every k from 0 to 54 (54: the whole space); mostly small
        // regions, so that a large one does not decide most accesses
        case ($urandom_range(
            15
        ))
          0: k = ModelWordW;
          1, 2, 3: k = $urandom_range(ModelWordW);
          default: k = $urandom_range(12);
        endcase
        if (k >= ModelWordW) w = WordMask;
        else w = ((w & ~((64'd1 << (k + 1)) - 1)) | ((64'd1 << k) - 1)) & WordMask;
      end
      mc.addr[i] = w;
    end
  endfunction

  // Byte bounds of entry i, for the addresses to check
  function automatic longint unsigned entry_bound(int unsigned i, bit upper);
    int unsigned sz;
    case (mc.cfg[i][4:3])
      2'd1: begin
        if (!upper) return (i == 0) ? 64'd0 : (mc.addr[i-1] << 2);
        return mc.addr[i] << 2;
      end
      2'd2: return (mc.addr[i] << 2) + (upper ? 64'd4 : 64'd0);
      2'd3: begin
        sz = model_trailing_ones(mc.addr[i]) + 3;
        if (sz >= PADDR_W) return upper ? AddrMask + 1 : 64'd0;
        return (((mc.addr[i] << 2) >> sz) << sz) + (upper ? (64'd1 << sz) : 64'd0);
      end
      default: return random_word() << 2;
    endcase
  endfunction

  function automatic string config_text();
    string s = "";
    for (int unsigned i = 0; i < ModelEntries; i++)
    s = {
      s,
      $sformatf(
          "\n    entry %0d: cfg %02h (L %0d A %0d X %0d W %0d R %0d) pmpaddr %014h",
          i,
          mc.cfg[i],
          mc.cfg[i][7],
          mc.cfg[i][4:3],
          mc.cfg[i][2],
          mc.cfg[i][1],
          mc.cfg[i][0],
          mc.addr[i]
      )
    };
    return s;
  endfunction

  // Check one access in every size, kind and privilege
  task automatic check_address(longint unsigned byte_addr);
    automatic int unsigned privs[3] = '{0, 1, 3};
    for (int unsigned s = 0; s < 4; s++) begin
      longint unsigned pa = (byte_addr & AddrMask) & ~((64'd1 << s) - 1);
      for (int unsigned k = 0; k < 3; k++) begin
        for (int unsigned p = 0; p < 3; p++) begin
          pmp_why_e why;
          bit exp;
          exp   = model_check(mc, pa, s, k, privs[p], why);
          paddr = pa[PADDR_W-1:0];
          size  = s[1:0];
          kind  = wk_acc_kind_e'(k[1:0]);
          priv  = wk_priv_e'(privs[p][1:0]);
          #1;
          checks++;
          why_count[why]++;
          if (why == WHY_PERM && privs[p] == 3) locked_m++;
          if (why == WHY_PERM || why == WHY_M_UNLOCKED) begin
            for (int unsigned i = 0; i < ModelEntries; i++) begin
              if (model_byte_match(mc, i, pa)) begin
                if (mc.cfg[i][4:3] == 2'd3 && mc.addr[i] == WordMask) whole_space++;
                break;
              end
            end
          end
          if (ok !== exp) begin
            errors++;
            if (errors <= 10)
              $display(
                  "MISMATCH paddr %014h size %0d kind %0d priv %0d: expected ok %0d, got %b%s",
                  pa,
                  1 << s,
                  k,
                  privs[p],
                  exp,
                  ok,
                  config_text()
              );
          end
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("configs=%d", n_configs)) n_configs = 1500;
    if (!$value$plusargs("addrs=%d", n_addrs)) n_addrs = 24;
    for (int unsigned w = 0; w < WHY_N; w++) why_count[w] = 0;
    cfg   = '0;
    addr  = '0;
    paddr = '0;
    size  = '0;
    kind  = ACC_LOAD;
    priv  = PRIV_M;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned n = 0; n < n_configs; n++) begin
      random_config();
      for (int unsigned i = 0; i < ModelEntries; i++) begin
        cfg[i]  = mc.cfg[i];
        addr[i] = mc.addr[i][PMP_WORD_W-1:0];
      end
      if (mc.cfg[0][4:3] == 2'd1) tor_zero++;
      for (int unsigned i = 1; i < ModelEntries; i++)
      if (mc.cfg[i][4:3] == 2'd1 && mc.addr[i-1] >= mc.addr[i]) begin
        tor_inverted++;
        break;
      end
      // wk_pmp registers the decode: the check sees the configuration a cycle later
      @(posedge clk);
      @(negedge clk);
      for (int unsigned a = 0; a < n_addrs; a++) begin
        longint unsigned base;
        if ($urandom_range(7) == 0) base = random_word() << 2;
        else base = entry_bound($urandom_range(ModelEntries - 1), 1'($urandom_range(1)));
        base = base + longint'($urandom_range(32)) - 64'd16;
        check_address(base);
      end
      // Wait out the rest of the cycle so that the next configuration is applied at a clock edge
      @(negedge clk);
    end
    $display("tb_mmu_pmp: %0d configurations, %0d checks, %0d mismatches", n_configs, checks,
             errors);
    $display(
        "  decided by: no match in M %0d, no match in S/U %0d, partial match %0d, unlocked M %0d,",
        why_count[WHY_NO_MATCH_M], why_count[WHY_NO_MATCH_SU], why_count[WHY_PARTIAL],
        why_count[WHY_M_UNLOCKED]);
    $display("  permission bits %0d (M by a locked entry %0d); whole-space NAPOT %0d",
             why_count[WHY_PERM], locked_m, whole_space);
    $display("  configurations with entry 0 TOR %0d, with an inverted or empty TOR %0d", tor_zero,
             tor_inverted);
    if (errors != 0) $fatal(1, "tb_mmu_pmp: FAIL, %0d mismatches", errors);
    if (checks == 0 || why_count[WHY_NO_MATCH_M] == 0 || why_count[WHY_NO_MATCH_SU] == 0 ||
        why_count[WHY_PARTIAL] == 0 || why_count[WHY_M_UNLOCKED] == 0 ||
        why_count[WHY_PERM] == 0 || locked_m == 0 || whole_space == 0 || tor_zero == 0 ||
        tor_inverted == 0)
      $fatal(1, "tb_mmu_pmp: FAIL, a decision case was never reached");
    $display("tb_mmu_pmp: PASS");
    $finish;
  end

endmodule
