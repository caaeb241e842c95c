// wk_csr_pmp: PMP configuration and address registers (storage and WARL rules only; the
// checks belong to the MMU, which reads cfg_o and addr_o).
// pmpcfg0/2/.../14 (even addresses on RV64) hold eight 8-bit entries each; pmpaddr0..63 hold
// address bits [55:2]. Entries from PMP_ENTRIES upward read zero and ignore writes. WARL: the
// reserved bits [6:5] read zero, W=1 with R=0 stores W=0; a locked entry (L) ignores writes to
// its configuration and address; pmpaddr i also ignores writes while entry i+1 is locked with
// A = TOR. Granularity 4 bytes: NA4 is allowed and every address bit is stored. A write
// (wr_valid_i at commit) takes effect at the end of the cycle; reads are combinational.
module wk_csr_pmp
  import wk_pkg::*;
  import wk_rob_pkg::*;
#(
    parameter  int unsigned PMP_ENTRIES = wk_cfg_pkg::PMP_REGIONS,
    localparam int unsigned PMP_ADDR_W  = PADDR_W - 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Write at commit
    input  logic                           wr_valid_i,
    input  logic         [           11:0] wr_addr_i,
    input  wk_xlen_t                       wr_data_i,
    // Read
    input  logic         [           11:0] rd_addr_i,
    output logic                           rd_hit_o,
    output wk_xlen_t                       rd_data_o,
    // To the MMU
    output wk_pmp_cfg_t  [PMP_ENTRIES-1:0] cfg_o,
    output wk_pmp_addr_t [PMP_ENTRIES-1:0] addr_o
);

  if (PMP_ENTRIES < 1 || PMP_ENTRIES > 16) begin : g_bad_entries
    $error("wk_csr_pmp: PMP_ENTRIES must be 1 to 16");
  end

  // pmpcfg fields
  localparam int unsigned CfgR = 0;
  localparam int unsigned CfgW = 1;
  localparam int unsigned CfgL = 7;
  localparam logic [7:0] CfgMask = 8'b1001_1111;  // R, W, X, A, L
  localparam logic [1:0] ATor = 2'd1;
  localparam int unsigned EntriesPerCfg = XLEN / 8;  // eight entries per pmpcfg on RV64
  localparam int unsigned InCfgMask = EntriesPerCfg - 1;

  localparam logic [7:0] CFG_PAGE = 8'h3A;  // 0x3A0 to 0x3AF
  localparam logic [11:0] ADDR_FIRST = 12'(CSR_PMPADDR0);
  localparam logic [11:0] ADDR_LAST = 12'h3EF;  // pmpaddr63

  logic [           7:0] cfg_q [PMP_ENTRIES];
  logic [PMP_ADDR_W-1:0] addr_q[PMP_ENTRIES];

  // Entry e is locked / locked with A = TOR.
  function automatic logic locked(logic [7:0] cfg);
    return cfg[CfgL];
  endfunction

  // Configuration byte as stored from a written byte.
  function automatic logic [7:0] legal_cfg(logic [7:0] wbyte);
    logic [7:0] c;
    c = wbyte & CfgMask;
    if (!c[CfgR]) c[CfgW] = 1'b0;
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------------------
  logic       wr_cfg;
  logic [5:0] wr_cfg_base;  // first entry of the written pmpcfg register
  logic       wr_addr;
  logic [5:0] wr_addr_entry;

  assign wr_cfg        = wr_valid_i && (wr_addr_i[11:4] == CFG_PAGE) && !wr_addr_i[0];
  assign wr_cfg_base   = {wr_addr_i[3:1], 3'b000};
  assign wr_addr       = wr_valid_i && (wr_addr_i >= ADDR_FIRST) && (wr_addr_i <= ADDR_LAST);
  assign wr_addr_entry = 6'(wr_addr_i - ADDR_FIRST);

  for (genvar e = 0; e < PMP_ENTRIES; e++) begin : g_entry
    localparam int unsigned CfgBase = e & ~InCfgMask;  // first entry of its pmpcfg
    localparam int unsigned CfgLsb = 8 * (e & InCfgMask);  // its byte in the pmpcfg
    logic next_tor_locked;  // entry e+1 is locked with A = TOR

    if (e + 1 < PMP_ENTRIES) begin : g_next
      assign next_tor_locked = locked(cfg_q[e+1]) && (cfg_q[e+1][4:3] == ATor);
    end else begin : g_last
      assign next_tor_locked = 1'b0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[e] <= '0;
      end else if (wr_cfg && (wr_cfg_base == 6'(CfgBase)) && !locked(cfg_q[e])) begin
        cfg_q[e] <= legal_cfg(wr_data_i[CfgLsb+:8]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_q[e] <= '0;
      end else if (wr_addr && (wr_addr_entry == 6'(e)) && !locked(
              cfg_q[e]
          ) && !next_tor_locked) begin
        addr_q[e] <= wr_data_i[PMP_ADDR_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------------------
  logic [5:0] rd_cfg_base;
  logic [5:0] rd_addr_entry;

  assign rd_cfg_base   = {rd_addr_i[3:1], 3'b000};
  assign rd_addr_entry = 6'(rd_addr_i - ADDR_FIRST);

  always_comb begin
    rd_hit_o  = 1'b0;
    rd_data_o = '0;
    if ((rd_addr_i[11:4] == CFG_PAGE) && !rd_addr_i[0]) begin
      rd_hit_o = 1'b1;
      for (int unsigned e = 0; e < PMP_ENTRIES; e++) begin
        if (rd_cfg_base == 6'(e & ~InCfgMask)) begin
          rd_data_o[8*(e&InCfgMask)+:8] = cfg_q[e];
        end
      end
    end else if ((rd_addr_i >= ADDR_FIRST) && (rd_addr_i <= ADDR_LAST)) begin
      rd_hit_o = 1'b1;
      for (int unsigned e = 0; e < PMP_ENTRIES; e++) begin
        if (rd_addr_entry == 6'(e)) rd_data_o = XLEN'(addr_q[e]);
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < PMP_ENTRIES; e++) begin
      cfg_o[e]  = cfg_q[e];
      addr_o[e] = addr_q[e];
    end
  end

endmodule
