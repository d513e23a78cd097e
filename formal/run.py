#!/usr/bin/env python3
"""Run the SymbiYosys proofs, or the deliberate faults that each proof must catch."""

import argparse
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
FORMAL = ROOT / "formal"
BUILD = ROOT / "build" / "formal"


@dataclass
class Proof:
    name: str
    group: str
    top: str
    files: list
    engine: str = "abc pdr"
    depth: int = 0
    timeout: int = 600
    zmax: int = 64
    mode: str = "prove"
    defs: dict = field(default_factory=dict)
    cuts: list = field(default_factory=list)
    drop: list = field(default_factory=list)


# Sizes are cut through the shared constants, so every module of a proof sees
# the same small table, pool or slot count.
SMALL_BURSTS = {"BT_DEPTH": 16, "TAG_W": 4}
SMALL_REORDER = {
    "BT_DEPTH": 4, "TAG_W": 2, "RO_DESC": 4, "DESC_W": 2, "RO_PAGES": 4, "PAGE_W": 2, "PCNT_W": 3,
    "CWPAGE_W": 1, "IDX_W": 3, "ONU_W": 1, "BURST_W": 2, "ING_SLOTS": 2, "ISLOT_W": 1,
}
# two descriptors, so the progress bound is short enough for the depth
SMALL_PROGRESS = {
    **SMALL_REORDER, "BT_DEPTH": 2, "TAG_W": 1, "RO_DESC": 2, "DESC_W": 1, "RO_PAGES": 2, "PAGE_W": 1,
    "IDX_W": 2, "BURST_W": 1,
}

# four ONUs, two to a counter row
SMALL_ONUS = {"ONU_W": 2}

GS_FILES = ["common/nh_ram_sp.v", "common/nh_fifo.v", "gs/nh_gs_mux.v", "gs/nh_gs_line.v",
            "gs/nh_gs_accept.v", "gs/nh_gs_table.v", "gs/nh_gs_head.v", "gs/nh_gs_abort.v",
            "gs/nh_gs.v", "sva/nh_gs_sva.sv"]

RO_FILES = ["common/nh_ram_sp.v", "common/nh_ram_1r1w.v", "common/nh_fifo.v", "ro/nh_ro_ffs.v",
            "ro/nh_ro_age.v", "ro/nh_ro_pages.v", "ro/nh_ro_abort.v", "ro/nh_ro_feed.v",
            "ro/nh_ro_out.v", "ro/nh_ro.v", "sva/nh_ro_sva.sv"]

DC_FILES = ["macros/fakeram7_64x256.v", "common/nh_ram_sp.v", "dc/nh_dc_msg.v", "dc/nh_dc_ctl.v",
            "sva/nh_dc_sva.sv"]
# eight block columns, so the column masks stay small
SMALL_DECODER = {"BT_DEPTH": 4, "TAG_W": 2, "NB_MAX": 8, "COL_W": 3}

# The outcome of the commit checks becomes a free value, so a commit may pass
# or fail at any time. That only widens what the use counts and slot states
# can see. The design is flattened when it is read, so the cut names the wire
# inside the top.
CT_CUTS = ["nh_ct_fv/w:*commit_ok_s1"]

SC_FILES = ["sc/nh_sc_drr.v", "sc/nh_sc.v", "sva/nh_sc_sva.sv"]
# four tags and four ONUs, so that every decoder slot can hold its own
SMALL_SCHEDULER = {"BT_DEPTH": 4, "TAG_W": 2, "ONU_W": 2}

CT_FILES = ["macros/fakeregfile_32x46.v", "common/nh_ram_1r1w.v", "ct/nh_ct_rot.v", "ct/nh_ct.v", "sva/nh_ct_sva.sv"]

PROOFS = [
    # longest first, so that two jobs finish together
    Proof(
        name="ro_flow",
        group="reorder: order, one record each, single owners",
        top="nh_ro_fv",
        files=RO_FILES,
        defs=SMALL_REORDER,
        engine="smtbmc bitwuzla",
        mode="bmc",
        depth=18,
    ),
    Proof(
        name="ro_reach",
        group="reorder: the assumptions leave room for traffic",
        top="nh_ro_fv",
        files=RO_FILES,
        defs=SMALL_PROGRESS,
        engine="smtbmc bitwuzla",
        mode="cover",
        depth=17,
    ),
    Proof(
        name="ro_progress",
        group="reorder: delivery within its bound",
        top="nh_ro_fv",
        files=RO_FILES,
        defs=SMALL_PROGRESS,
        engine="smtbmc bitwuzla",
        mode="bmc",
        depth=30,
        # ro_flow checks the rest at the larger size
        drop=["{top}/c:*u_nh_ro_flow_sva.* {top}/c:*delivery_progress* %d"],
    ),
    Proof(
        name="gs_uses",
        group="burst table: code slot use returned once",
        top="nh_gs_fv",
        files=GS_FILES,
        defs=SMALL_BURSTS,
        engine="smtbmc yices",
        mode="bmc",
        depth=40,
    ),
    Proof(
        name="gs_table",
        group="burst table: allocation, release, aborts, names",
        top="nh_gs_fv",
        files=GS_FILES,
        defs=SMALL_BURSTS,
        engine="smtbmc yices",
        depth=40,
        # the use counts pass no induction, because only the grant rate
        # bounds them, and are checked to a depth by gs_uses
        drop=["{top}/c:*u_nh_gs_table_sva.*use_*"],
    ),
    Proof(
        name="gs_reach",
        group="burst table: the assumptions leave room for traffic",
        top="nh_gs_fv",
        files=GS_FILES,
        defs=SMALL_BURSTS,
        engine="smtbmc yices",
        mode="cover",
        depth=40,
    ),
    Proof(
        name="ig_reach",
        group="ingest slots: the assumptions leave room for traffic",
        top="nh_ig_slots_fv",
        files=["ig/nh_ig_slots.v", "sva/nh_ig_sva.sv"],
        engine="smtbmc yices",
        mode="cover",
        depth=12,
    ),
    Proof(
        name="ig_slots",
        group="ingest slots: ownership, arrival order",
        top="nh_ig_slots_fv",
        files=["ig/nh_ig_slots.v", "sva/nh_ig_sva.sv"],
    ),
    Proof(
        name="dc_ctl",
        group="decoder: message banks, reload, one unload per load",
        top="nh_dc_ctl_fv",
        files=DC_FILES,
        defs=SMALL_DECODER,
        zmax=16,
        engine="smtbmc bitwuzla",
        mode="bmc",
        depth=30,
        timeout=900,
    ),
    Proof(
        name="dc_reach",
        group="decoder: the assumptions leave room for traffic",
        top="nh_dc_ctl_fv",
        files=DC_FILES,
        defs=SMALL_DECODER,
        zmax=16,
        engine="smtbmc bitwuzla",
        mode="cover",
        depth=30,
        timeout=900,
    ),
    Proof(
        name="ct_uses",
        group="code table: no open or row write of a slot in use",
        top="nh_ct_fv",
        files=CT_FILES,
        zmax=16,
        engine="smtbmc yices",
        mode="bmc",
        depth=30,
        cuts=CT_CUTS,
    ),
    Proof(
        name="sc_rules",
        group="scheduler: pool, floor, soft mark, decisions",
        top="nh_sc_fv",
        files=SC_FILES,
        defs=SMALL_SCHEDULER,
        zmax=16,
        engine="smtbmc bitwuzla",
        mode="bmc",
        depth=24,
    ),
    Proof(
        name="sc_reach",
        group="scheduler: the assumptions leave room for traffic",
        top="nh_sc_fv",
        files=SC_FILES,
        defs=SMALL_SCHEDULER,
        zmax=16,
        engine="smtbmc bitwuzla",
        mode="cover",
        depth=16,
    ),
    Proof(
        name="ct_reach",
        group="code table: the assumptions leave room for traffic",
        top="nh_ct_fv",
        files=CT_FILES,
        zmax=16,
        engine="smtbmc yices",
        mode="cover",
        depth=16,
        cuts=CT_CUTS,
    ),
    Proof(
        name="rg_count",
        group="event counters: saturation, clear on write",
        top="nh_rg_cnt_fv",
        files=["rg/nh_rg_cnt.v", "sva/nh_rg_sva.sv"],
    ),
    Proof(
        name="rg_onu",
        group="per-ONU counters: every event counted once",
        top="nh_rg_onu_fv",
        files=["common/nh_ram_1r1w.v", "rg/nh_rg_cnt.v", "rg/nh_rg_field.v", "rg/nh_rg_onu.v",
               "sva/nh_rg_sva.sv"],
        defs=SMALL_ONUS,
        engine="smtbmc yices",
        depth=8,
    ),
]


@dataclass
class Fault:
    proof: str
    file: str
    old: str
    new: str


# Deliberate test bugs. Each is applied to a copy of the RTL under build/ and
# its proof must fail.
FAULTS = [
    Fault(
        proof="ig_slots",
        file="ig/nh_ig_slots.v",
        old="if (pending[j] && older_q[j*ING_SLOTS+i]) head_blocked = 1'b1;",
        new="if (waiting[j] && older_q[j*ING_SLOTS+i]) head_blocked = 1'b1;",
    ),
    Fault(
        proof="gs_table",
        file="gs/nh_gs_abort.v",
        old="hit[b] = hit[b] && table_alloc[b] && !taken_q[b];",
        new="hit[b] = hit[b] && table_alloc[b];",
    ),
    Fault(
        proof="gs_table",
        file="gs/nh_gs_table.v",
        old="wire [BT_DEPTH-1:0] last_hot = (co_ig_valid && co_ig_last) ? (one << co_ig_tag) : {BT_DEPTH{1'b0}};",
        new="wire [BT_DEPTH-1:0] last_hot = co_ig_valid ? (one << co_ig_tag) : {BT_DEPTH{1'b0}};",
    ),
    Fault(
        proof="gs_uses",
        file="gs/nh_gs_table.v",
        old="wire to_table = take && (take_slot == SLOT);",
        new="wire to_table = 1'b0;",
    ),
    Fault(
        proof="dc_ctl",
        file="dc/nh_dc_ctl.v",
        old="assign s4_slot = issue_slot;",
        new="assign s4_slot = turn_q + 2'd3;",
    ),
    Fault(
        proof="dc_ctl",
        file="dc/nh_dc_msg.v",
        old="wire write = s4_write && (s4_slot == b);",
        new="wire write = s4_write && (p3_slot == b);",
    ),
    Fault(
        proof="dc_ctl",
        file="dc/nh_dc_ctl.v",
        old="localparam [SETTLE_W-1:0] SETTLE = 3'd5;",
        new="localparam [SETTLE_W-1:0] SETTLE = 3'd2;",
    ),
    Fault(
        proof="dc_ctl",
        file="dc/nh_dc_ctl.v",
        old="if (ul_push_valid && (ul_push_slot == k[DSLOT_W-1:0])) st_q[k] <= ST_IDLE;",
        new="if (ul_push_valid && (ul_push_slot == k[DSLOT_W-1:0]) && !abt_q[k]) st_q[k] <= ST_IDLE;",
    ),
    Fault(
        proof="dc_ctl",
        file="dc/nh_dc_ctl.v",
        old="((st_q[c] == ST_IDLE) || stop_free[c] ||",
        new="((st_q[c] != ST_LOAD) || stop_free[c] ||",
    ),
    Fault(
        proof="dc_ctl",
        file="dc/nh_dc_ctl.v",
        old="dc_sc_bnd_dslot <= bnd_slot;",
        new="dc_sc_bnd_dslot <= {1'b0, bnd_slot[0]};",
    ),
    Fault(
        proof="sc_rules",
        file="sc/nh_sc.v",
        old="wire bnd_extra_ok = (pool_q >= ONE_ITER) && soft_ok_q;",
        new="wire bnd_extra_ok = soft_ok_q;",
    ),
    Fault(
        proof="sc_rules",
        file="sc/nh_sc.v",
        old="pool_q <= (pool_sum > pool_ceiling) ? rg_sc_pool_max : pool_sum[POOL_W-1:0];",
        new="pool_q <= pool_sum[POOL_W-1:0];",
    ),
    Fault(
        proof="sc_rules",
        file="sc/nh_sc.v",
        old="wire high_water = {1'b0, ig_sc_level} >= high_level;",
        new="wire high_water = {1'b0, ig_sc_level} + 1'b1 >= high_level;",
    ),
    Fault(
        proof="sc_rules",
        file="sc/nh_sc.v",
        old="wire bnd_stopping = (slot_state_q[bnd_slot] == SLOT_STOP);",
        new="wire bnd_stopping = (slot_state_q[bnd_slot] == SLOT_STOP) || !soft_ok_q;",
    ),
    Fault(
        proof="sc_rules",
        file="sc/nh_sc.v",
        old="else soft_ok_q <= ig_sc_level < rg_sc_soft_mark;",
        new="else soft_ok_q <= ig_sc_level <= rg_sc_soft_mark;",
    ),
    Fault(
        proof="ct_uses",
        file="ct/nh_ct.v",
        old="wire open_ok_s2 = (uses_q[slot_s2] == {USE_W{1'b0}}) && !acquire_hit_s2;",
        new="wire open_ok_s2 = !acquire_hit_s2;",
    ),
    Fault(
        proof="ct_uses",
        file="ct/nh_ct.v",
        old="do_row_s2 <= open_q[cmd_slot_s1] && (cmd_row_s1 < MB_MAX);",
        new="do_row_s2 <= cmd_row_s1 < MB_MAX;",
    ),
    Fault(
        proof="ct_uses",
        file="ct/nh_ct.v",
        old="err_s2 <= !(open_q[cmd_slot_s1] && (cmd_row_s1 < MB_MAX));\n"
            "            refused_s2 <= !(open_q[cmd_slot_s1] && (cmd_row_s1 < MB_MAX));",
        new="err_s2 <= !(cmd_row_s1 < MB_MAX);\n            refused_s2 <= !(cmd_row_s1 < MB_MAX);",
    ),
    Fault(
        proof="rg_count",
        file="rg/nh_rg_cnt.v",
        old="count_q <= {31'd0, count_en};",
        new="count_q <= 32'd0;",
    ),
    Fault(
        proof="rg_onu",
        file="rg/nh_rg_field.v",
        old="wire from_s3_at_s1 = valid_s3 && (row_s3 == row_s1);",
        new="wire from_s3_at_s1 = 1'b0;",
    ),
    Fault(
        proof="rg_onu",
        file="rg/nh_rg_field.v",
        old="zero_s2 <= (zero_q[onu_s1] && !event_hits_s1) || clear_hits_s1;",
        new="zero_s2 <= zero_q[onu_s1] || clear_hits_s1;",
    ),
    Fault(
        proof="ro_flow",
        file="ro/nh_ro.v",
        old="desc_blocked_q[alloc_desc_s1] <= pred_found;",
        new="desc_blocked_q[alloc_desc_s1] <= 1'b0;",
    ),
    Fault(
        proof="ro_flow",
        file="ro/nh_ro_pages.v",
        old="assign page_taken[p] = dc_ro_wr_valid && (next_page_q == p);",
        new="assign page_taken[p] = 1'b0;",
    ),
    Fault(
        proof="ro_progress",
        file="ro/nh_ro.v",
        old="sel_valid_q <= deliver_found;",
        new="sel_valid_q <= 1'b0;",
    ),
]


def write_defs(proof, include):
    """Copy the shared constants with the proof's sizes."""
    text = (RTL / "include" / "nh_defs.vh").read_text()
    for name, value in proof.defs.items():
        text, count = re.subn(rf"^localparam {name} = [^;]+;", f"localparam {name} = {value};", text,
                              flags=re.M)
        if count != 1:
            raise SystemExit(f"error: {name} is not a constant of nh_defs.vh")
    include.mkdir(parents=True, exist_ok=True)
    (include / "nh_defs.vh").write_text(text)


def write_sby(proof, work, rtl):
    include = work / "include"
    write_defs(proof, include)
    sources = [str(rtl / f) for f in proof.files] + [str(FORMAL / f"{proof.top}.sv")]
    if proof.engine.startswith("abc"):
        # bit-level engines get the design mapped here, so that the x of an
        # out-of-range part-select becomes a free value instead of an error
        lowering = "memory_map\nopt -fast\ntechmap\nopt -fast\n"
    else:
        lowering = ""
    options = [f"mode {proof.mode}"]
    if proof.depth:
        options.append(f"depth {proof.depth}")
    text = "\n".join([
        "[options]",
        *options,
        "",
        "[engines]",
        proof.engine,
        "",
        "[script]",
        f"read_slang -D FORMAL -I {include} -G ZMAX={proof.zmax} --top {proof.top} " + " ".join(sources),
        f"prep -top {proof.top}",
        *[line for cut in proof.cuts for line in (f"select -assert-min 1 {cut}", f"cutpoint {cut}")],
        *[f"chformal -assert -remove {cells.format(top=proof.top)}" for cells in proof.drop],
        lowering + "setundef -anyseq",
        "",
    ])
    sby = work / f"{proof.name}.sby"
    sby.write_text(text)
    return sby


def run_one(proof, work, rtl):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    sby = write_sby(proof, work, rtl)
    start = time.monotonic()
    try:
        result = subprocess.run(["sby", "-f", sby.name], cwd=work, capture_output=True, text=True,
                                timeout=proof.timeout)
        log = result.stdout
        match = re.search(r"DONE \((\w+), rc=\d+\)", log)
        status = match.group(1) if match else "ERROR"
    except subprocess.TimeoutExpired as expired:
        log = expired.stdout.decode() if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        status = "TIMEOUT"
    seconds = time.monotonic() - start
    (work / "run.log").write_text(log)
    failed = [line.split("summary:", 1)[1].strip() for line in log.splitlines()
              if "failed assertion" in line or "failed cover" in line]
    return status, seconds, failed


def depth_text(proof):
    if proof.mode == "cover":
        return f"cover, depth {proof.depth}"
    if proof.mode == "bmc":
        return f"bounded, depth {proof.depth}"
    if proof.engine.startswith("smtbmc"):
        return f"unbounded, induction depth {proof.depth}"
    return "unbounded"


def run_proofs(proofs, jobs):
    def task(proof):
        return proof, run_one(proof, BUILD / proof.name, RTL)

    ok = True
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for proof, (status, seconds, failed) in pool.map(task, proofs):
            print(f"{proof.name:<12} {proof.group:<54} {proof.engine:<16} {depth_text(proof):<32} "
                  f"{status:<8} {seconds:6.0f} s", flush=True)
            for line in failed:
                print(f"    {line}")
            ok = ok and status == "PASS"
    return ok


def run_faults(faults, jobs):
    proofs = {proof.name: proof for proof in PROOFS}

    def task(item):
        index, fault = item
        proof = proofs[fault.proof]
        work = BUILD / "faults" / f"{fault.proof}_{index}"
        rtl = work / "rtl"
        if work.exists():
            shutil.rmtree(work)
        shutil.copytree(RTL, rtl)
        target = rtl / fault.file
        text = target.read_text()
        if text.count(fault.old) != 1:
            return fault, ("NOLINE", 0.0, [])
        target.write_text(text.replace(fault.old, fault.new))
        return fault, run_one(proof, work / "proof", rtl)

    ok = True
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for fault, (status, seconds, failed) in pool.map(task, enumerate(faults)):
            caught = status == "FAIL"
            print(f"{fault.proof:<12} {fault.file:<24} {'caught' if caught else 'MISSED ' + status:<16} "
                  f"{seconds:6.0f} s  {fault.new.strip()}", flush=True)
            for line in failed:
                print(f"    {line}")
            ok = ok and caught
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="names of the proofs to run, space separated")
    parser.add_argument("--faults", action="store_true", help="run the deliberate faults instead")
    parser.add_argument("--bmc", type=int, default=0,
                        help="check to this depth with smtbmc instead, to find traces quickly")
    parser.add_argument("--solver", default="yices", help="solver of --bmc")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("error: sby is not on PATH", file=sys.stderr)
        return 1
    names = args.only.split()
    if args.faults:
        faults = [fault for fault in FAULTS if not names or fault.proof in names]
        ok = run_faults(faults, args.jobs)
    else:
        proofs = [proof for proof in PROOFS if not names or proof.name in names]
        if args.bmc:
            proofs = [Proof(**{**proof.__dict__, "name": f"{proof.name}_{args.solver}",
                               "engine": f"smtbmc {args.solver}", "mode": "bmc", "depth": args.bmc})
                      for proof in proofs]
        if names and len(proofs) != len(names):
            print(f"error: unknown proof in {args.only}", file=sys.stderr)
            return 1
        ok = run_proofs(proofs, args.jobs)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
