// wk_dcache_tb_memory: flat byte-addressed memory of the testbench. Double words that were never
// written hold a hash of their address, so the slave's memory and the reference memories start
// equal without being loaded. Used for the AXI slave's memory and for the reference memories.
class wk_dcache_tb_memory;
  local logic [63:0] dw[longint unsigned];  // written double words, by address[63:3]

  static function logic [63:0] initial_dw(longint unsigned dw_index);
    longint unsigned x;
    x = dw_index * 64'h9E37_79B9_7F4A_7C15 ^ 64'hD1B5_4A32_D192_ED03;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x;
  endfunction

  function logic [63:0] read_dw(longint unsigned addr);
    longint unsigned k = addr >> 3;
    if (dw.exists(k)) return dw[k];
    return initial_dw(k);
  endfunction

  // Writes the byte lanes of be (lane i is byte addr[2:0] = i of the double word).
  function void write_dw(longint unsigned addr, logic [63:0] data, logic [7:0] be);
    logic [63:0] w;
    w = read_dw(addr);
    for (int i = 0; i < 8; i++) if (be[i]) w[8*i+:8] = data[8*i+:8];
    dw[addr>>3] = w;
  endfunction

  function logic [127:0] read_beat(longint unsigned addr);
    longint unsigned a = addr & ~64'hF;
    return {read_dw(a + 8), read_dw(a)};
  endfunction

  function void write_beat(longint unsigned addr, logic [127:0] data, logic [15:0] strb);
    longint unsigned a = addr & ~64'hF;
    write_dw(a, data[63:0], strb[7:0]);
    write_dw(a + 8, data[127:64], strb[15:8]);
  endfunction

  function logic [511:0] read_line(longint unsigned addr);
    logic [511:0] l;
    longint unsigned a = addr & ~64'h3F;
    for (int i = 0; i < 8; i++) l[64*i+:64] = read_dw(a + 64'(8 * i));
    return l;
  endfunction

  function void copy_from(wk_dcache_tb_memory other);
    dw = other.dw;
  endfunction

  // Counts the double words at or above lo where the two memories differ; reports the first few.
  function int unsigned compare(wk_dcache_tb_memory other, string what, longint unsigned lo);
    int unsigned n = 0;
    longint unsigned keys[longint unsigned];
    foreach (dw[k]) keys[k] = k;
    foreach (other.dw[k]) keys[k] = k;
    foreach (keys[k]) begin
      if ((k << 3) < lo) continue;
      if (read_dw(k << 3) !== other.read_dw(k << 3)) begin
        if (n < 8) begin
          $display("[dcache tb] %s: %h holds %h, reference %h", what, k << 3, other.read_dw(k << 3
                   ), read_dw(k << 3));
        end
        n++;
      end
    end
    return n;
  endfunction
endclass
