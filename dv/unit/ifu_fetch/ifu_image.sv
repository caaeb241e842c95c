// ifu_image: the memory image of the fetch-unit test and its fault map.
// A program region of random instructions (16- and 32-bit ALU ops, direct and indirect jumps,
// conditional branches, some arbitrary parcels) with jump targets inside the region; every
// other address holds a fixed pseudo-random parcel. Lines listed in err_line answer fills with
// an error. fault() is the fetch fault of an address as the specification defines it: a
// non-zero pc[63:56], a physical address outside cacheable main memory, or an error line.
class ifu_image;
  localparam logic [63:0] CacheBase = 64'h8000_0000;
  localparam logic [63:0] CacheLimit = 64'h1_0000_0000;

  logic [63:0] base;
  int unsigned size;
  logic [15:0] parcels[logic [63:0]];
  bit err_line[logic [63:0]];

  function new(logic [63:0] base_addr, int unsigned bytes);
    base = base_addr;
    size = bytes;
  endfunction

  function automatic logic [15:0] parcel(logic [63:0] addr);
    logic [63:0] a;
    logic [63:0] h;
    a = {addr[63:1], 1'b0};
    if (parcels.exists(a)) return parcels[a];
    h = (a ^ (a >> 17)) * 64'h9E37_79B9_7F4A_7C15;
    return h[47:32];
  endfunction

  function automatic bit cacheable(logic [63:0] addr);
    return addr[63:56] == 8'h00 && addr >= CacheBase && addr < CacheLimit;
  endfunction

  function automatic bit fault(logic [63:0] addr);
    return !cacheable(addr) || err_line.exists(addr >> 6);
  endfunction

  function automatic bit in_program(logic [63:0] addr);
    return addr >= base && addr < base + 64'(size);
  endfunction

  function automatic logic [63:0] rand_target();
    return base + 64'(($urandom % (size / 2)) * 2);
  endfunction

  // A random target within range bytes of pc, inside the region, as an offset.
  function automatic longint near_offset(logic [63:0] pc, int unsigned range);
    longint off;
    logic [63:0] t;
    for (int tries = 0; tries < 20; tries++) begin
      off = longint'($urandom % (2 * range)) - longint'(range);
      off = off & ~longint'(1);
      t   = pc + 64'(off);
      if (in_program(t)) return off;
    end
    return 0;
  endfunction

  function automatic void put32(logic [63:0] a, logic [31:0] w);
    parcels[a]   = w[15:0];
    parcels[a+2] = w[31:16];
  endfunction

  // Encoders of the few forms the program uses (unprivileged specification formats)
  function automatic logic [31:0] enc_jal(logic [4:0] rd, longint off);
    logic [20:0] i;
    i = 21'(off);
    return {i[20], i[10:1], i[11], i[19:12], rd, 7'b1101111};
  endfunction

  function automatic logic [31:0] enc_branch(logic [2:0] f3, longint off);
    logic [12:0] i;
    i = 13'(off);
    return {i[12], i[10:5], 5'($urandom), 5'($urandom), f3, i[4:1], i[11], 7'b1100011};
  endfunction

  function automatic logic [15:0] enc_cj(longint off);
    logic [11:0] i;
    i = 12'(off);
    return {3'b101, i[11], i[4], i[9:8], i[10], i[6], i[7], i[3:1], i[5], 2'b01};
  endfunction

  function automatic logic [15:0] enc_cb(bit bnez, longint off);
    logic [8:0] i;
    i = 9'(off);
    return {2'b11, bnez, i[8], i[4:3], 3'($urandom), i[7:6], i[2:1], i[5], 2'b01};
  endfunction

  // A 16-bit parcel that is not a jump or branch (quadrant 0..2, not c.j/c.beqz/c.bnez/c.jr)
  function automatic logic [15:0] rand_rvc_alu();
    logic [15:0] h;
    do begin
      h = 16'($urandom);
      if (h[1:0] == 2'b11) h[1:0] = 2'b10;
    end while ((h[1:0] == 2'b01 && h[15:13] >= 3'b101) ||
               (h[1:0] == 2'b10 && h[15:13] == 3'b100 && h[6:2] == 5'd0));
    return h;
  endfunction

  function automatic void build();
    logic [63:0] a;
    logic [4:0] rd;
    int unsigned pick;
    a = base;
    while (a < base + 64'(size) - 4) begin
      pick = $urandom % 100;
      rd   = 5'($urandom);
      if (pick < 42) begin
        put32(a, {12'($urandom), 5'($urandom), 3'b000, rd, 7'b0010011});  // addi
        a += 4;
      end else if (pick < 70) begin
        parcels[a] = rand_rvc_alu();
        a += 2;
      end else if (pick < 75) begin
        rd = ($urandom % 3 == 0) ? 5'd1 : ($urandom % 4 == 0) ? 5'd5 : 5'd0;
        put32(a, enc_jal(rd, near_offset(a, 4096)));
        a += 4;
      end else if (pick < 78) begin
        parcels[a] = enc_cj(near_offset(a, 2000));
        a += 2;
      end else if (pick < 85) begin
        put32(a, enc_branch(3'($urandom % 2 == 0 ? 0 : 5), near_offset(a, 4000)));
        a += 4;
      end else if (pick < 88) begin
        parcels[a] = enc_cb(1'($urandom), near_offset(a, 250));
        a += 2;
      end else if (pick < 92) begin
        // jalr, c.jr or c.jalr with a link register now and then
        case ($urandom % 3)
          0: begin
            put32(a, {12'($urandom), ($urandom % 2 == 0) ? 5'd1 : 5'd7, 3'b000, rd, 7'b1100111});
            a += 4;
          end
          1: begin
            parcels[a] = {4'b1000, ($urandom % 2 == 0) ? 5'd1 : 5'd9, 5'd0, 2'b10};
            a += 2;
          end
          default: begin
            parcels[a] = {4'b1001, 5'd6 + 5'($urandom % 8), 5'd0, 2'b10};
            a += 2;
          end
        endcase
      end else begin
        parcels[a] = 16'($urandom);
        a += 2;
      end
    end
  endfunction

  // Error lines: a fraction of the program's lines (per thousand).
  function automatic void add_error_lines(int unsigned per_mille);
    for (logic [63:0] l = base >> 6; l < (base + 64'(size)) >> 6; l++) begin
      if ($urandom % 1000 < per_mille) err_line[l] = 1'b1;
    end
  endfunction
endclass
