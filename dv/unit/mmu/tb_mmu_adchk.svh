// tb_mmu_adchk: checker of the walkers' A/D updates (Svadu, doc/mmu.rst A and D bits, the
// privileged specification's translation process, step 7) against the reference model. It
// keeps the lookups that missed (the accesses that may have started a walk: VA, kind and
// context with the oldest-op flag) for a while, and checks every update offered to the
// D-cache (DCW_AD): it must set a bit that is clear (A, or D with set_d), PMP must allow the
// PTE write (S privilege, 8 bytes), and some recent lookup's walk, over the PTE values the
// model allows, must reach that PTE address with that leaf value and pass the leaf's
// permission check for its access (A is never set for an access that faults); set_d only for
// a store that was the oldest op. At the end of a phase the image is checked: a PTE the
// walkers updated differs from the last value software wrote only in A and D being set.
class tb_mmu_adchk;

  localparam u64_t Keep = 3000;  // cycles a missed lookup may take to reach its update
  localparam u64_t AdMask = (64'd1 << PteA) | (64'd1 << PteD);

  typedef struct {
    u64_t        va;
    int unsigned kind;
    ctx_t        ctx;
    u64_t        cycle;
  } rec_t;

  tb_mmu_ref   ref_m;
  tb_mmu_image img;
  rec_t        recs          [$];
  int unsigned errors;
  int unsigned updates;
  int unsigned d_updates;
  int unsigned image_checked;

  function new(tb_mmu_ref r, tb_mmu_image image);
    ref_m = r;
    img   = image;
  endfunction

  static function bit same(rec_t a, u64_t va, int unsigned kind, ctx_t c);
    return (a.va >> 12) == (va >> 12) && a.kind == kind && a.ctx.priv == c.priv &&
        a.ctx.ld_st_priv == c.ld_st_priv && a.ctx.sum == c.sum && a.ctx.mxr == c.mxr &&
        a.ctx.asid == c.asid && a.ctx.root_ppn == c.root_ppn && a.ctx.oldest == c.oldest &&
        a.ctx.satp_mode == c.satp_mode;
  endfunction

  // A lookup of ITLB port 0 or the DTLB missed at cycle now
  function void note_miss(u64_t va, int unsigned kind, ctx_t c, u64_t now);
    rec_t r;
    while (recs.size() > 0 && recs[0].cycle + Keep < now) void'(recs.pop_front());
    foreach (recs[i]) begin
      if (same(recs[i], va, kind, c)) begin
        recs[i].cycle = now;
        return;
      end
    end
    r.va = va;
    r.kind = kind;
    r.ctx = c;
    r.cycle = now;
    recs.push_back(r);
  endfunction

  // Does the walk of record r at cycle t reach the leaf pte at pa with its permissions?
  function bit reaches(rec_t r, u64_t pa, u64_t pte, u64_t t);
    walk_t ws[$];
    int unsigned priv;
    priv = (r.kind == KindFetch) ? r.ctx.priv : r.ctx.ld_st_priv;
    if (r.ctx.satp_mode != SatpSv39 || priv == PrivM) return 1'b0;
    ref_m.walk_all((r.va >> 12) & 64'h7FF_FFFF, r.ctx.asid, r.ctx.root_ppn, t, ws);
    foreach (ws[i]) begin
      if (ws[i].kind == WalkLeaf && ws[i].last_pa == pa && ws[i].pte == pte && tb_mmu_ref::perm_ok(
              pte, r.kind, priv, r.ctx.sum, r.ctx.mxr
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // An update offered at cycle now; returns 0 (and reports) when it breaks a rule
  function bit check_update(u64_t pa, u64_t pte, bit set_d, bit adue, u64_t now);
    bit found;
    string s;
    updates++;
    if (set_d) d_updates++;
    s = "";
    if (!adue) s = "with menvcfg.ADUE clear";
    else if (pte[PteA] && !(set_d && !pte[PteD])) s = "that sets no bit that is clear";
    else if (!ref_m.pte_write_pmp_ok(pa)) s = "of a PTE that PMP does not let S mode write";
    else begin
      found = 1'b0;
      for (int i = int'(recs.size()) - 1; i >= 0; i--) begin  // the latest first
        if (recs[i].cycle + Keep < now) continue;
        if (set_d && !(recs[i].kind == KindStore && recs[i].ctx.oldest)) continue;
        if (reaches(recs[i], pa, pte, now) || reaches(recs[i], pa, pte, recs[i].cycle)) begin
          found = 1'b1;
          break;
        end
      end
      if (!found)
        s = set_d ? "setting D without an oldest store whose walk reaches this leaf with W" :
            "without a missed access whose walk reaches this leaf and passes its permissions";
    end
    if (s == "") return 1'b1;
    errors++;
    if (errors <= 20) begin
      $display("%0d: ERROR A/D update of PTE %014h = %016h (set_d %0d) %s", now, pa, pte, set_d, s);
      foreach (recs[i])
      if (recs[i].cycle + 200 >= now)
        $display(
            "      recent miss at %0d: VA %016h kind %0d priv %0d/%0d oldest %0d ASID %04h",
            recs[i].cycle,
            recs[i].va,
            recs[i].kind,
            recs[i].ctx.priv,
            recs[i].ctx.ld_st_priv,
            recs[i].ctx.oldest,
            recs[i].ctx.asid
        );
    end
    return 1'b0;
  endfunction

  // The image after a phase: hardware only set A and D on the software value
  function void check_image(u64_t now);
    u64_t v;
    u64_t sw;
    foreach (img.hw_set[pa]) begin
      image_checked++;
      v  = img.read(pa);
      sw = img.sw_val.exists(pa) ? img.sw_val[pa] : 64'd0;
      if ((v & ~AdMask) != (sw & ~AdMask) || (v & sw) != sw) begin
        errors++;
        if (errors <= 20)
          $display(
              "%0d: ERROR PTE %014h = %016h after A/D updates of the software value %016h",
              now,
              pa,
              v,
              sw
          );
      end
    end
    img.hw_set.delete();
  endfunction

endclass
