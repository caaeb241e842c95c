// Reference model of the PMP check, written from the RISC-V privileged specification (Physical
// Memory Protection: address matching, priority and matching logic) and doc/registers.rst (PMP):
// 8 entries, 4-byte granularity, pmpaddr holding address bits [55:2]. The model works byte by
// byte on the access, independently of any decoded form: an entry matches a byte when the
// byte lies in its range; the lowest-numbered entry that matches any byte of the access decides;
// it must match every byte, else the access fails; its R, W or X bit is needed, except in M mode
// when the entry is not locked; with no entry matching, M mode succeeds and S and U fail (at
// least one entry is implemented).

localparam int unsigned ModelEntries = 8;
localparam int unsigned ModelWordW = 54;  // pmpaddr bits: address [55:2]

typedef struct {
  logic [7:0]      cfg[ModelEntries];
  longint unsigned addr[ModelEntries];  // 54-bit pmpaddr values
} pmp_model_cfg_t;

// Why the model decided as it did (coverage of the hard cases)
typedef enum int unsigned {
  WHY_NO_MATCH_M,
  WHY_NO_MATCH_SU,
  WHY_PARTIAL,
  WHY_M_UNLOCKED,
  WHY_PERM,
  WHY_N
} pmp_why_e;

// Number of trailing ones of a pmpaddr value (54 for all ones)
function automatic int unsigned model_trailing_ones(longint unsigned a);
  int unsigned k = 0;
  while (k < ModelWordW && a[k]) k++;
  return k;
endfunction

// Does entry i match the byte at address y (a 56-bit physical address)?
function automatic bit model_byte_match(pmp_model_cfg_t c, int unsigned i, longint unsigned y);
  longint unsigned lo;
  longint unsigned hi;
  int unsigned sz;
  case (c.cfg[i][4:3])
    2'd0: return 1'b0;  // OFF
    2'd1: begin  // TOR: pmpaddr[i-1] <= y[55:2] < pmpaddr[i]; entry 0 from address 0
      lo = (i == 0) ? 64'd0 : (c.addr[i-1] << 2);
      hi = c.addr[i] << 2;
      return (y >= lo) && (y < hi);
    end
    2'd2: return (y >> 2) == c.addr[i];  // NA4: one 4-byte word
    default: begin  // NAPOT: 2^(k+3) bytes, k trailing ones of pmpaddr
      sz = model_trailing_ones(c.addr[i]) + 3;
      return (y >> sz) == ((c.addr[i] << 2) >> sz);
    end
  endcase
endfunction

// Expected result of an access of 2^size_log2 bytes at pa (aligned)
function automatic bit model_check(pmp_model_cfg_t c, longint unsigned pa, int unsigned size_log2,
                                   int unsigned kind, int unsigned priv, output pmp_why_e why);
  int unsigned nbytes = 1 << size_log2;
  for (int unsigned i = 0; i < ModelEntries; i++) begin
    int unsigned hits = 0;
    for (int unsigned b = 0; b < nbytes; b++) hits += model_byte_match(c, i, pa + longint'(b));
    if (hits == 0) continue;
    if (hits != nbytes) begin
      why = WHY_PARTIAL;
      return 1'b0;
    end
    if (priv == 3 && !c.cfg[i][7]) begin
      why = WHY_M_UNLOCKED;
      return 1'b1;
    end
    why = WHY_PERM;
    case (kind)
      0: return c.cfg[i][2];  // fetch: X
      1: return c.cfg[i][0];  // load, LR: R
      default: return c.cfg[i][1];  // store, SC, AMO: W
    endcase
  end
  why = (priv == 3) ? WHY_NO_MATCH_M : WHY_NO_MATCH_SU;
  return priv == 3;
endfunction
