// wk_pmp_check: one PMP check port, combinational. The access (physical address, log2 of its
// bytes, kind, privilege) is checked on its first and last 4-byte word: the lowest-numbered
// region that matches either word decides; it must match both (a partial match fails) and
// grant the access's R, W or X bit, which M mode needs only from a locked region. With no
// region matching, M mode passes and S and U fail. ok_o low is an access fault.
module wk_pmp_check
  import wk_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned REGIONS = wk_cfg_pkg::PMP_REGIONS
) (
    input  wk_pmp_region_t [REGIONS-1:0] region_i,
    input  wk_paddr_t                    paddr_i,
    input  logic           [        1:0] size_i,    // log2 of the access bytes, aligned
    input  wk_acc_kind_e                 kind_i,
    input  wk_priv_e                     priv_i,
    output logic                         ok_o
);

  wk_pmp_word_t w0;
  wk_pmp_word_t w1;

  // Naturally aligned accesses of up to 8 bytes cover one word, or two for 8 bytes.
  assign w0 = paddr_i[PADDR_W-1:2];
  assign w1 = (size_i == 2'd3) ? {paddr_i[PADDR_W-1:3], 1'b1} : w0;

  function automatic logic word_match(wk_pmp_mode_e mode, wk_pmp_word_t lo, wk_pmp_word_t hi,
                                      wk_pmp_word_t w);
    case (mode)
      PMP_TOR:   return (w >= lo) && (w < hi);
      PMP_NAPOT: return ((w ^ lo) & ~hi) == '0;
      default:   return 1'b0;
    endcase
  endfunction

  logic [REGIONS-1:0] m0;
  logic [REGIONS-1:0] m1;
  logic [REGIONS-1:0] any;
  logic [REGIONS-1:0] first;  // one-hot: the deciding region
  logic [REGIONS-1:0] grant;

  always_comb begin
    for (int unsigned i = 0; i < REGIONS; i++) begin
      m0[i]  = word_match(region_i[i].mode, region_i[i].lo, region_i[i].hi, w0);
      m1[i]  = word_match(region_i[i].mode, region_i[i].lo, region_i[i].hi, w1);
      any[i] = m0[i] || m1[i];
      case (kind_i)
        ACC_FETCH: grant[i] = region_i[i].x;
        ACC_LOAD:  grant[i] = region_i[i].r;
        default:   grant[i] = region_i[i].w;
      endcase
      grant[i] = m0[i] && m1[i] && (grant[i] || ((priv_i == PRIV_M) && !region_i[i].l));
    end
    first = any & ~(any - REGIONS'(1));
  end

  // The byte offset within a word does not matter at 4-byte granularity.
  logic unused_offset;
  assign unused_offset = ^paddr_i[1:0];

  assign ok_o = (any == '0) ? (priv_i == PRIV_M) : |(first & grant);

endmodule
