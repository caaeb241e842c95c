#!/usr/bin/env python3
"""Random instruction program generator of the top-level tests.

Writes one assembly program for the test programs' start-up code (crt0.S, wk_test.h):
    wk_rand_gen.py --name rand_<stream>_<seed> -o out.S [--length N]
Streams: int (integer and M-extension arithmetic), br (forward branches, bounded loops,
direct and indirect calls), mem (loads, stores, store-load pairs, AMOs, LR/SC on a 4 KiB
buffer), csr (CSR read-modify-write on scratch and trap CSRs, illegal CSR accesses caught by
the self-checking handler), mix (all of them), alias (loads and stores on 128 bytes of the
buffer, many stores with an address that waits for a divide followed by a load of
overlapping bytes: memory-ordering violations and their replays), fp (F and D ops in every
format and rounding mode, FP loads and stores, moves and conversions to and from the integer
registers, fflags and frm accesses, mixed with integer, branch and memory code; FS is set to
Initial and every FP register written first). The same name always gives the same program.
Programs read no counter and no device, so their retire sequence is deterministic: the
Spike scoreboard checks them, and standalone Spike must run them to the pass exit.
"""
import argparse
import random
import sys

POOL = [1, 3, 4, 5, 6, 7] + list(range(9, 31))  # x2 sp, x8 memory base, x31 macro scratch
INTERESTING = [0, 1, 2, -1, -2, 0x7FFFFFFFFFFFFFFF, -0x8000000000000000, 0xFFFFFFFF,
               0x80000000, 0x7FFFFFFF, 0x100000000, 0x5555555555555555, -0x5555555555555556]
R_OPS = ["add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu", "addw", "subw",
         "sllw", "srlw", "sraw", "mul", "mulh", "mulhu", "mulhsu", "mulw", "div", "divu", "rem",
         "remu", "divw", "divuw", "remw", "remuw"]
I_OPS = ["addi", "andi", "ori", "xori", "slti", "sltiu", "addiw"]
SH_OPS = [("slli", 63), ("srli", 63), ("srai", 63), ("slliw", 31), ("srliw", 31), ("sraiw", 31)]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
AMOS = ["amoswap", "amoadd", "amoand", "amoor", "amoxor", "amomax", "amomin", "amomaxu",
        "amominu"]
RW_CSRS = ["mscratch", "sscratch", "mepc", "sepc", "mtval", "stval", "mcause", "scause",
           "mcounteren", "scounteren"]
RO_CSRS = ["mhartid", "misa"]
# FP operand patterns (binary64, and binary32 NaN-boxed): zeros, ones, subnormals, extremes,
# infinities, quiet and signaling NaNs, values one ULP apart, and an improperly boxed one.
FP_VALUES = [0x0, 0x8000000000000000, 0x3FF0000000000000, 0xBFF8000000000000,
             0x000FFFFFFFFFFFFF, 0x0000000000000001, 0x7FEFFFFFFFFFFFFF, 0x7FF0000000000000,
             0xFFF0000000000000, 0x7FF8000000000000, 0x7FF4000000000000, 0x0010000000000000,
             0x3FF0000000000001, 0x3FB999999999999A, 0xC3E0000000000000, 0x41DFFFFFFFC00000,
             0xFFFFFFFF00000000, 0xFFFFFFFF80000000, 0xFFFFFFFF3F800000, 0xFFFFFFFF007FFFFF,
             0xFFFFFFFF00000001, 0xFFFFFFFF7F7FFFFF, 0xFFFFFFFF7F800000, 0xFFFFFFFF7FC00000,
             0xFFFFFFFF7FA00000, 0xFFFFFFFF00800000, 0xFFFFFFFF3F800001, 0xFFFFFFFF4F000000,
             0x000000003F800000]
FP_RM = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
FP_R3 = ["fmadd", "fmsub", "fnmadd", "fnmsub"]
FP_R2 = ["fadd", "fsub", "fmul"]
FP_NORM = ["fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax"]
FP_CMP = ["feq", "flt", "fle"]


class Gen:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.out = []
        self.label = 0
        self.funcs = 0

    def emit(self, s):
        self.out.append("  " + s)

    def new_label(self):
        self.label += 1
        return f".Lg{self.label}"

    def reg(self, avoid=()):
        return self.rng.choice([r for r in POOL if r not in avoid])

    def value(self):
        if self.rng.random() < 0.4:
            return self.rng.choice(INTERESTING)
        return self.rng.getrandbits(64) - (1 << 63)

    def int_op(self, avoid=()):
        r = self.rng.random()
        d = self.reg(avoid)
        if r < 0.45:
            self.emit(f"{self.rng.choice(R_OPS)} x{d}, x{self.reg()}, x{self.reg()}")
        elif r < 0.7:
            imm = self.rng.randint(-2048, 2047)
            self.emit(f"{self.rng.choice(I_OPS)} x{d}, x{self.reg()}, {imm}")
        elif r < 0.85:
            op, mx = self.rng.choice(SH_OPS)
            self.emit(f"{op} x{d}, x{self.reg()}, {self.rng.randint(0, mx)}")
        elif r < 0.92:
            self.emit(f"lui x{d}, {self.rng.randint(0, 0xFFFFF):#x}")
        elif r < 0.96:
            self.emit(f"auipc x{d}, {self.rng.randint(0, 0xFFFFF):#x}")
        else:
            self.emit(f"li x{d}, {self.value()}")

    def mem_op(self):
        r = self.rng.random()
        if r < 0.35:
            op, n = self.rng.choice(LOADS)
            self.emit(f"{op} x{self.reg()}, {self.offset(n)}(s0)")
        elif r < 0.65:
            op, n = self.rng.choice(STORES)
            self.emit(f"{op} x{self.reg()}, {self.offset(n)}(s0)")
        elif r < 0.8:
            # A store and an overlapping load: forwarding or a partial-overlap stall.
            sop, sn = self.rng.choice(STORES)
            lop, ln = self.rng.choice(LOADS)
            off = self.offset(8)
            self.emit(f"{sop} x{self.reg()}, {off + self.rng.randrange(0, 8, sn)}(s0)")
            self.emit(f"{lop} x{self.reg()}, {off + self.rng.randrange(0, 8, ln)}(s0)")
        elif r < 0.9:
            t = self.reg()
            width = self.rng.choice(["w", "d"])
            self.emit(f"addi x{t}, s0, {self.offset(8 if width == 'd' else 4)}")
            self.emit(f"{self.rng.choice(AMOS)}.{width} x{self.reg()}, x{self.reg()}, (x{t})")
        else:
            t = self.reg()
            width = self.rng.choice(["w", "d"])
            d = self.reg((t,))
            self.emit(f"addi x{t}, s0, {self.offset(8 if width == 'd' else 4)}")
            self.emit(f"lr.{width} x{d}, (x{t})")
            self.emit(f"sc.{width} x{self.reg((t,))}, x{self.reg()}, (x{t})")

    def offset(self, n):
        return self.rng.randrange(-2048, 2048 - 8, n)

    def alias_op(self):
        r = self.rng.random()
        if r < 0.4:
            # A store whose base waits for a divide, then a load of the same double word with
            # an address known at once: the load executes first and may overlap the store.
            t = self.reg()
            self.emit(f"div x{t}, x{self.reg()}, x{self.reg()}")
            self.emit(f"andi x{t}, x{t}, 0")
            self.emit(f"add x{t}, x{t}, s0")
            sop, sn = self.rng.choice(STORES)
            lop, ln = self.rng.choice(LOADS)
            off = self.rng.randrange(-64, 64, 8)
            self.emit(f"{sop} x{self.reg()}, {off + self.rng.randrange(0, 8, sn)}(x{t})")
            for _ in range(self.rng.randint(0, 2)):
                self.int_op()
            self.emit(f"{lop} x{self.reg()}, {off + self.rng.randrange(0, 8, ln)}(s0)")
        elif r < 0.7:
            op, n = self.rng.choice(LOADS)
            self.emit(f"{op} x{self.reg()}, {self.rng.randrange(-64, 64, n)}(s0)")
        else:
            op, n = self.rng.choice(STORES)
            self.emit(f"{op} x{self.reg()}, {self.rng.randrange(-64, 64, n)}(s0)")

    def csr_op(self):
        r = self.rng.random()
        csr = self.rng.choice(RW_CSRS)
        if r < 0.5:
            op = self.rng.choice(["csrrw", "csrrs", "csrrc"])
            self.emit(f"{op} x{self.reg()}, {csr}, x{self.reg()}")
        elif r < 0.8:
            op = self.rng.choice(["csrrwi", "csrrsi", "csrrci"])
            self.emit(f"{op} x{self.reg()}, {csr}, {self.rng.randint(0, 31)}")
        elif r < 0.9:
            self.emit(f"csrr x{self.reg()}, {self.rng.choice(RO_CSRS)}")
        else:
            # An illegal CSR access, caught and skipped by the M-mode handler.
            lab = self.new_label()
            self.emit(f"EXPECT_TRAP CAUSE_ILLEGAL_INSN, {lab}, 0")
            self.out.append(f"{lab}:")
            if self.rng.random() < 0.5:
                self.emit(f"csrw mhartid, x{self.reg()}")
            else:
                self.emit(f"csrr x{self.reg()}, 0x8FF")
            self.emit(f"CHECK_TRAPPED {0x100 + self.label % 0x100}")

    def freg(self):
        return self.rng.randrange(32)

    def fp_op(self):
        g = self.rng
        r = g.random()
        f = g.choice(["s", "d"])
        rm = g.choice(FP_RM)
        d, a, b, c = self.freg(), self.freg(), self.freg(), self.freg()
        if r < 0.22:
            self.emit(f"{g.choice(FP_R3)}.{f} f{d}, f{a}, f{b}, f{c}, {rm}")
        elif r < 0.42:
            self.emit(f"{g.choice(FP_R2)}.{f} f{d}, f{a}, f{b}, {rm}")
        elif r < 0.47:
            if g.random() < 0.5:
                self.emit(f"fdiv.{f} f{d}, f{a}, f{b}, {rm}")
            else:
                self.emit(f"fsqrt.{f} f{d}, f{a}, {rm}")
        elif r < 0.55:
            self.emit(f"{g.choice(FP_NORM)}.{f} f{d}, f{a}, f{b}")
        elif r < 0.61:
            self.emit(f"{g.choice(FP_CMP)}.{f} x{self.reg()}, f{a}, f{b}")
        elif r < 0.67:
            it = g.choice(["w", "wu", "l", "lu"])
            self.emit(f"fcvt.{it}.{f} x{self.reg()}, f{a}, {rm}")
        elif r < 0.73:
            it = g.choice(["w", "wu", "l", "lu"])
            # fcvt.d.w and fcvt.d.wu are exact: the assembler takes no rounding mode.
            exact = f == "d" and it in ("w", "wu")
            self.emit(f"fcvt.{f}.{it} f{d}, x{self.reg()}" + ("" if exact else f", {rm}"))
        elif r < 0.76:
            if f == "s":
                self.emit(f"fcvt.s.d f{d}, f{a}, {rm}")
            else:
                self.emit(f"fcvt.d.s f{d}, f{a}")
        elif r < 0.80:
            self.emit(f"fclass.{f} x{self.reg()}, f{a}")
        elif r < 0.85:
            if g.random() < 0.5:
                self.emit(f"fmv.x.{'w' if f == 's' else 'd'} x{self.reg()}, f{a}")
            else:
                self.emit(f"fmv.{'w' if f == 's' else 'd'}.x f{d}, x{self.reg()}")
        elif r < 0.93:
            n = 4 if f == "s" else 8
            op = g.choice(["fl", "fs"]) + ("w" if f == "s" else "d")
            self.emit(f"{op} f{d}, {self.offset(n)}(s0)")
        elif r < 0.97:
            self.emit(f"csrrs x{self.reg()}, fflags, x0" if g.random() < 0.5
                      else f"fsflags x{self.reg()}, x0")
        else:
            self.emit(f"fsrmi x{self.reg()}, {g.randint(0, 4)}")

    def branch_block(self, depth=0):
        r = self.rng.random()
        if r < 0.5 or depth > 1:
            br = self.rng.choice(["beq", "bne", "blt", "bge", "bltu", "bgeu"])
            lab = self.new_label()
            self.emit(f"{br} x{self.reg()}, x{self.reg()}, {lab}")
            for _ in range(self.rng.randint(1, 6)):
                self.int_op()
            self.out.append(f"{lab}:")
        elif r < 0.75:
            c = self.reg()
            lab = self.new_label()
            self.emit(f"li x{c}, {self.rng.randint(1, 12)}")
            self.out.append(f"{lab}:")
            for _ in range(self.rng.randint(1, 8)):
                if self.rng.random() < 0.2:
                    self.branch_block_avoiding(c)
                else:
                    self.int_op(avoid=(c,))
            self.emit(f"addi x{c}, x{c}, -1")
            self.emit(f"bnez x{c}, {lab}")
        else:
            f = self.rng.randrange(self.funcs) if self.funcs else 0
            if self.rng.random() < 0.5:
                self.emit(f"call wk_rand_f{f}")
            else:
                t = self.reg((1,))
                self.emit(f"la x{t}, wk_rand_f{f}")
                self.emit(f"jalr x1, 0(x{t})")

    def branch_block_avoiding(self, c):
        br = self.rng.choice(["beq", "bne", "blt", "bge", "bltu", "bgeu"])
        lab = self.new_label()
        self.emit(f"{br} x{self.reg()}, x{self.reg()}, {lab}")
        for _ in range(self.rng.randint(1, 4)):
            self.int_op(avoid=(c,))
        self.out.append(f"{lab}:")

    def program(self, stream, length):
        self.funcs = 4
        self.out += ["#include \"wk_test.h\"", "", "  .data", "  .align 6", "wk_rand_buf:"]
        for _ in range(512):
            self.out.append(f"  .dword {self.rng.getrandbits(64):#018x}")
        self.out += ["", "  .text", "  .globl main", "main:"]
        self.emit("addi sp, sp, -16")
        self.emit("sd ra, 0(sp)")
        self.emit("la s0, wk_rand_buf + 2048")
        for r in POOL:
            self.emit(f"li x{r}, {self.value()}")
        if stream == "fp":
            # FS = Initial, then every FP register gets a pattern (they are unknown at reset).
            self.emit("li x5, 0x2000")
            self.emit("csrs mstatus, x5")
            for fr in range(32):
                self.emit(f"li x5, {self.rng.choice(FP_VALUES):#x}")
                self.emit(f"fmv.d.x f{fr}, x5")
            self.emit(f"fsrmi {self.rng.randint(0, 4)}")
        kinds = {"int": ["int"], "br": ["br", "int"], "mem": ["mem", "int"], "csr": ["csr", "int"],
                 "mix": ["int", "br", "mem", "csr"], "alias": ["alias", "int"],
                 "fp": ["fp", "fp", "fp", "int", "mem", "br"]}[stream]
        n = 0
        while n < length:
            k = self.rng.choice(kinds)
            before = len(self.out)
            if k == "int":
                self.int_op()
            elif k == "br":
                self.branch_block()
            elif k == "mem":
                self.mem_op()
            elif k == "alias":
                self.alias_op()
            elif k == "fp":
                self.fp_op()
            else:
                self.csr_op()
            n += len(self.out) - before
        self.emit("ld ra, 0(sp)")
        self.emit("addi sp, sp, 16")
        self.emit("li a0, 0")
        self.emit("ret")
        for f in range(self.funcs):
            self.out.append(f"wk_rand_f{f}:")
            for _ in range(self.rng.randint(2, 10)):
                self.int_op(avoid=(1,))
            self.emit("ret")
        return "\n".join(self.out) + "\n"


def main():
    ap = argparse.ArgumentParser(description=__doc__,
                                 formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("--name", required=True, help="rand_<stream>_<seed>")
    ap.add_argument("--length", type=int, default=1500)
    ap.add_argument("-o", "--output", required=True)
    args = ap.parse_args()
    parts = args.name.split("_")
    streams = ["int", "br", "mem", "csr", "mix", "alias", "fp"]
    if len(parts) != 3 or parts[0] != "rand" or parts[1] not in streams:
        sys.exit(f"{args.name}: expected rand_<int|br|mem|csr|mix|alias|fp>_<seed>")
    stream, seed = parts[1], int(parts[2])
    text = Gen(seed * 1000 + streams.index(stream)).program(
        stream, args.length)
    header = (f"/* Generated by dv/gen/wk_rand_gen.py --name {args.name}: "
              f"stream {stream}, seed {seed}. */\n")
    with open(args.output, "w") as f:
        f.write(header + text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
