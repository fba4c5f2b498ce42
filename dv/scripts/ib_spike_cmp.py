#!/usr/bin/env python3
"""Compares Spike's commit log (--log-commits) of a program with the core's retirement trace.

Usage: ib_spike_cmp.py SPIKE_LOG CORE_TRACE SYMBOLS

Both streams start at the program entry (_start; Spike's boot ROM is skipped) and end with the
store to tohost. Retired instructions are compared one by one: pc, encoding, the destination
register value (integer, or FP: FLW's from its record, an FP-unit op's from its completion record,
the trace's "D" lines matched by tag to the oldest op owing one), and the address and data of
stores. The accrued flags are compared where software reads them (fflags, fcsr). Values that
legitimately differ between two implementations (counters, identification and misa) are not compared; a register that holds one,
or a value computed from one, is tainted until overwritten by an untainted result, and tainted
store data and register values are not compared. Taint also passes through memory: the bytes a
store writes with tainted data are tainted until stored again with untainted data, and a load
that reads a tainted byte gives a tainted result (a counter value saved on the stack and
restored). Exits 1 on the first mismatch, printing it.
"""
import re
import sys

# CSRs whose values differ between implementations: counters and their high halves, ID, misa.
VOLATILE_CSRS = set(range(0xB00, 0xB20)) | set(range(0xB80, 0xBA0)) | set(range(0xC00, 0xC20)) \
    | set(range(0xC80, 0xCA0)) | {0xF11, 0xF12, 0xF13, 0xF15, 0x301}

SPIKE_RE = re.compile(r"core\s+\d+:\s+(\d+)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)")


def sources(insn):
    """Source registers read by an instruction (RV32IMAC, Zb*, Zicond, Zicsr, F): integer
    registers as 0..31, FP registers as 32..63."""
    if insn & 3 != 3:
        c = insn & 0xFFFF
        q, f3 = c & 3, c >> 13
        r1p, r2p = 8 + ((c >> 7) & 7), 8 + ((c >> 2) & 7)
        rd, rs2 = (c >> 7) & 31, (c >> 2) & 31
        if q == 0:
            return {0: [2], 2: [r1p], 3: [r1p], 6: [r1p, r2p], 7: [r1p, 32 + r2p]}.get(f3, [])
        if q == 1:
            if f3 in (0, 3) and rd:
                return [rd]
            if f3 == 4:
                return [r1p, r2p] if (c >> 10) & 3 == 3 else [r1p]
            if f3 in (6, 7):
                return [r1p]
            return []
        if f3 == 0:
            return [rd]
        if f3 in (2, 3):
            return [2]
        if f3 == 6:
            return [2, rs2]
        if f3 == 7:
            return [2, 32 + rs2]
        if f3 == 4:
            if rs2 == 0:
                return [rd]
            return [rd, rs2] if (c >> 12) & 1 else [rs2]
        return []
    opc = insn & 0x7F
    rs1, rs2 = (insn >> 15) & 31, (insn >> 20) & 31
    if opc in (0x33, 0x23, 0x63, 0x2F):
        return [rs1, rs2]
    if opc in (0x13, 0x03, 0x67):
        return [rs1]
    if opc == 0x73 and (insn >> 12) & 7 in (1, 2, 3):
        return [rs1]
    if opc == 0x07:
        return [rs1]
    if opc == 0x27:
        return [rs1, 32 + rs2]
    if opc in (0x43, 0x47, 0x4B, 0x4F):
        return [32 + rs1, 32 + rs2, 32 + (insn >> 27)]
    if opc == 0x53:
        f7 = insn >> 25
        if f7 in (0x68, 0x78):
            return [rs1]
        if f7 in (0x2C, 0x60, 0x70):
            return [32 + rs1]
        return [32 + rs1, 32 + rs2]
    return []


def fp_dest(insn):
    """The FP register an instruction writes (FLW, C.FLW, C.FLWSP, FP-unit ops with an FP
    destination), or None."""
    if insn & 3 != 3:
        c = insn & 0xFFFF
        if c & 3 == 0 and c >> 13 == 3:
            return 8 + ((c >> 2) & 7)
        if c & 3 == 2 and c >> 13 == 3:
            return (c >> 7) & 31
        return None
    opc, rd = insn & 0x7F, (insn >> 7) & 31
    if opc in (0x07, 0x43, 0x47, 0x4B, 0x4F):
        return rd
    if opc == 0x53 and (insn >> 25) not in (0x50, 0x60, 0x70):
        return rd
    return None


def parse_spike(path, start, tohost):
    out = []
    started = False
    with open(path) as f:
        for line in f:
            m = SPIKE_RE.match(line)
            if not m:
                continue
            pc, insn, rest = int(m.group(2), 16), int(m.group(3), 16), m.group(4)
            if not started:
                if pc != start:
                    continue
                started = True
            rec = {"pc": pc, "insn": insn, "rd": None, "frd": None, "csr": None, "store": None}
            toks = rest.split()
            i = 0
            while i < len(toks):
                t = toks[i]
                if re.fullmatch(r"x\d+", t):
                    rec["rd"] = (int(t[1:]), int(toks[i + 1], 16))
                    i += 2
                elif re.fullmatch(r"f\d+", t):
                    rec["frd"] = (int(t[1:]), int(toks[i + 1], 16) & 0xFFFFFFFF)
                    i += 2
                elif re.fullmatch(r"c[0-9a-f]+_\w+", t):
                    i += 2
                elif t == "mem":
                    if i + 2 < len(toks) and toks[i + 2].startswith("0x"):
                        rec["store"] = (int(toks[i + 1], 16), int(toks[i + 2], 16))
                        i += 3
                    else:
                        i += 2
                else:
                    i += 1
            out.append(rec)
            if rec["store"] and rec["store"][0] & ~3 == tohost:
                break
    return out


def parse_core(path, tohost):
    out = []
    owed = []  # records of FP-unit ops waiting for their completion line, oldest first
    ended = False
    with open(path) as f:
        for line in f:
            v = line.split()
            if len(v) == 6 and v[1] == "D":
                tag, frd, val = int(v[2]), int(v[3]), int(v[4], 16)
                for k, rec in enumerate(owed):
                    if rec["tag"] == tag:
                        rec["frd"] = (frd, val)
                        del owed[k]
                        break
                continue
            if ended or len(v) < 16 or int(v[2]) != 1:
                continue
            pc, insn = int(v[3], 16), int(v[4], 16)
            rd_we, rd, rd_val = int(v[5]), int(v[6]), int(v[7], 16)
            mem_valid, mem_we, addr, be, wdata = int(v[8]), int(v[9]), int(v[10], 16), \
                int(v[11], 16), int(v[12], 16)
            rec = {"pc": pc, "insn": insn, "rd": (rd, rd_val) if rd_we and rd else None,
                   "store": (addr, wdata, be) if mem_valid and mem_we else None,
                   "load": (addr, be) if mem_valid and not mem_we else None, "frd": None,
                   "fp_late": False}
            if len(v) >= 22:
                if int(v[16]):
                    rec["frd"] = (int(v[17]), int(v[18], 16))
                if int(v[19]):
                    rec["fp_late"] = True
                    rec["tag"] = int(v[20])
                    owed.append(rec)
            out.append(rec)
            if rec["store"] and addr & ~3 == tohost:
                ended = True  # completion lines that follow still count
    return out


def main():
    spike_log, core_trace, sym_file = sys.argv[1:4]
    syms = {}
    with open(sym_file) as f:
        for line in f:
            p = line.split()
            if len(p) == 3:
                syms[p[2]] = int(p[0], 16)
    start, tohost = syms["_start"], syms["tohost"]
    sp = parse_spike(spike_log, start, tohost)
    co = parse_core(core_trace, tohost)
    if not sp or not co:
        print(f"FAIL: empty stream (spike {len(sp)}, core {len(co)})")
        return 1
    tainted = set()
    mem_tainted = set()  # byte addresses holding a tainted value
    for n, (s, c) in enumerate(zip(sp, co)):
        where = f"instruction {n} pc {c['pc']:08x}"
        if s["pc"] != c["pc"] or s["insn"] != c["insn"]:
            print(f"FAIL: {where}: spike pc {s['pc']:08x} insn {s['insn']:08x}, "
                  f"core insn {c['insn']:08x}")
            return 1
        insn = c["insn"]
        srcs = sources(insn)
        is_csr = insn & 3 == 3 and insn & 0x7F == 0x73 and (insn >> 12) & 7 != 0
        volatile = is_csr and (insn >> 20) in VOLATILE_CSRS
        taint = volatile or any(r in tainted for r in srcs if r)
        if c["load"]:
            laddr, lbe = c["load"]
            lbytes = [(laddr & ~3) + i for i in range(4) if (lbe >> i) & 1]
            taint = taint or any(b in mem_tainted for b in lbytes)
        if c["store"]:
            addr, wdata, be = c["store"]
            if not s["store"]:
                print(f"FAIL: {where}: core stores to {addr:08x}, spike has no store")
                return 1
            mask = sum(0xFF << (8 * i) for i in range(4) if (be >> i) & 1)
            shift = 8 * ((be & -be).bit_length() - 1)
            data_tainted = insn & 3 == 3 and srcs[1:2] and srcs[1] in tainted \
                or insn & 3 != 3 and any(r in tainted for r in srcs[1:])
            for i in range(4):
                if (be >> i) & 1:
                    if data_tainted:
                        mem_tainted.add((addr & ~3) + i)
                    else:
                        mem_tainted.discard((addr & ~3) + i)
            if s["store"][0] != addr:
                print(f"FAIL: {where}: store address core {addr:08x} spike {s['store'][0]:08x}")
                return 1
            if not data_tainted and ((s["store"][1] << shift) & mask) != (wdata & mask):
                print(f"FAIL: {where}: store data core {wdata & mask:08x} "
                      f"spike {(s['store'][1] << shift) & mask:08x}")
                return 1
        if c["rd"]:
            rd, val = c["rd"]
            if taint:
                tainted.add(rd)
            else:
                tainted.discard(rd)
                if not s["rd"] or s["rd"][0] != rd or s["rd"][1] & 0xFFFFFFFF != val:
                    print(f"FAIL: {where}: x{rd} core {val:08x} spike {s['rd']}")
                    return 1
        fd = fp_dest(insn)
        if fd is not None:
            if taint:
                tainted.add(32 + fd)
            elif c["frd"] is None:
                print(f"FAIL: {where}: f{fd} written, but the core reported no value "
                      f"(completion record missing)")
                return 1
            else:
                tainted.discard(32 + fd)
                frd, val = c["frd"]
                if not s["frd"] or s["frd"][0] != frd or s["frd"][1] != val:
                    print(f"FAIL: {where}: f{frd} core {val:08x} spike {s['frd']}")
                    return 1
    if len(sp) != len(co):
        print(f"FAIL: streams differ in length: spike {len(sp)}, core {len(co)}")
        return 1
    print(f"PASS: {len(co)} instructions match ({len(tainted)} registers tainted at the end)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
