#!/usr/bin/env python3
"""Deliberate test bugs of the formal planted-fault table, each on a copy of rtl/.

usage: formal/planted_faults.py [-j JOBS] [NAME ...]
"""

import argparse
import concurrent.futures
import json
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = ROOT / "build" / "formal_faults"
TIMEOUT = 1800

LISTS = {
    "nd_cq": ["dv/sim/stubs.f", "rtl/cq/cq.f", "rtl/qctx/qctx.f"],
    "nd_tags": ["dv/sim/stubs.f", "rtl/tags/tags.f"],
    "nd_ptrwalk": ["dv/sim/sim.f", "rtl/ptrwalk/ptrwalk.f"],
    "nd_wdma": ["dv/sim/sim.f", "rtl/wdma/wdma.f"],
    "nd_buffer": ["dv/sim/sim.f", "rtl/ptrwalk/ptrwalk.f", "rtl/wdma/wdma.f"],
    "nd_irq": ["rtl/irq/irq.f"],
    "nd_sqfetch": ["dv/sim/stubs.f", "rtl/sqfetch/sqfetch.f", "rtl/qctx/qctx.f"],
    "nd_cq_func": ["dv/sim/stubs.f", "rtl/cq/cq.f", "rtl/qctx/qctx.f"],
}

CQ = "rtl/cq/nd_cq.v"
HOLD = "rtl/cq/nd_cq_hold.v"
DISPATCH = "rtl/tags/nd_tags_dispatch.v"
FINISH = "rtl/tags/nd_tags_finish.v"
HELD = "rtl/tags/nd_tags_hold.v"
RECORD = "rtl/tags/nd_tags_record.v"
PIPE = "rtl/ptrwalk/nd_ptrwalk_pipe.v"
WALKER = "rtl/ptrwalk/nd_ptrwalk.v"
DECIDE = "rtl/ptrwalk/nd_ptrwalk_decide.v"
SIZE = "rtl/ptrwalk/nd_ptrwalk_size.v"
PACK = "rtl/wdma/nd_wdma_pack.v"
TRACK = "rtl/wdma/nd_wdma_track.v"
IRQ = "rtl/irq/nd_irq.v"
SQFETCH = "rtl/sqfetch/nd_sqfetch.v"

# name, file, old text, new text, proof, task, property, and a depth that
# replaces the task's own where a row needs a deeper run
FAULTS = [
    ("ring_page", CQ,
     "{1'b0, cq_tail_c2[QPTR_W-1:SLOT_LO_W]};",
     "{1'b0, cq_tail_c2[QPTR_W-1:SLOT_LO_W]} + 1'b1;",
     "nd_cq", "ring_slots", "cqe_in_ring", 18),
    ("ring_slot", CQ,
     "    cq_tail_c2[SLOT_LO_W-1:0],",
     "    cq_tail_next_c2[SLOT_LO_W-1:0],",
     "nd_cq", "ring_slots", "cqe_at_tail", 18),
    ("ring_head", CQ,
     "wire cq_full_db_c2 = (cq_tail_next_c2 == regs_db_wr_value);",
     "wire cq_full_db_c2 = (cq_tail_next_c2 == regs_db_wr_value + 1'b1);",
     "nd_cq", "ring_slots", "cqe_not_over_unreleased", 18),
    ("ring_phase", CQ,
     "(cq_phase_read_c1 ^ cq_wrap_read_c1);",
     "cq_phase_read_c1;",
     "nd_cq", "ring_slots", "cqe_phase", 22),
    ("cqe_cid", CQ,
     "cq_cqe_c2[CQE_CID_LSB+:16] = cq_cid_c2;",
     "cq_cqe_c2[CQE_CID_LSB+:16] = cq_cid_c2 ^ 16'd1;",
     "nd_cq", "tag_lists", "cqe_of_queued_record", 16),
    ("cqe_dw1", CQ,
     "cq_cqe_c2[CQE_DW1_LSB+:32] = cq_dw1_c2;",
     "cq_cqe_c2[CQE_DW1_LSB+:32] = cq_dw0_c2;",
     "nd_cq", "cqe_fields", "cqe_fields", 16),
    ("fresh_overtakes", CQ,
     "(cq_full_c2 || (!cq_replay_c2 && cq_held_c2));",
     "cq_full_c2;",
     "nd_cq", "cqe_in_arrival_order", "cqe_in_arrival_order", 20),
    ("free_on_post", CQ,
     "cq_free_valid <= cq_bvalid || cq_drop_c2;",
     "cq_free_valid <= cq_bvalid || cq_drop_c2 || cq_post_c2;",
     "nd_cq", "tag_ownership", "free_after_response", 16),
    ("replay_tag", HOLD,
     "assign cq_rpl_tag = hold_rq_tag;",
     "assign cq_rpl_tag = hold_rq_tag + 1'b1;",
     "nd_cq", "tag_ownership", "replay_of_parked", 22),
    ("no_drain_mark", HOLD,
     "if ((hold_db_dec[q] && hold_busy[q]) ||",
     "if ((hold_db_dec[q] && hold_busy[q] && 1'b0) ||",
     "nd_cq", "posted_within_bound", "posted_within_bound", 32),
    ("read_skips_mover", DISPATCH,
     "assign new_mover = (tags_s1_route_q == ROUTE_READ) || (tags_s1_route_q == ROUTE_WRITE);",
     "assign new_mover = (tags_s1_route_q == ROUTE_WRITE);",
     "nd_tags", "record_after_events", "record_after_events", 16),
    ("pend_kept", FINISH,
     "(tags_join_pend_q | tags_finish) & ~tags_take_dec & tags_keep;",
     "(tags_join_pend_q | tags_finish) & tags_keep;",
     "nd_tags", "record_once", "record_once", 16),
    ("record_cid", RECORD,
     "assign tags_rec_cid = tags_ra_rd_data[RA_CID_LSB+:SQE_CID_W];",
     "assign tags_rec_cid = tags_ra_rd_data[RA_CID_LSB+:SQE_CID_W] ^ 16'd4;",
     "nd_tags", "record_of_open_sqe", "record_of_open_sqe", 16),
    ("replay_read_tag", RECORD,
     "tags_rpl_take ? cq_rpl_tag :",
     "tags_rpl_take ? cq_rpl_tag + 1'b1 :",
     "nd_tags", "replay_answers_request", "replay_answers_request"),
    ("stage2_stays", DISPATCH,
     "end else if (tags_be_fire) begin\n      tags_s2_valid_q <= 1'b0;",
     "end else if (tags_be_fire) begin\n      tags_s2_valid_q <= 1'b1;",
     "nd_tags", "dispatch_of_open_sqe", "dispatch_of_open_sqe", 16),
    ("read_from_write", DISPATCH,
     "assign be_cmd_read = (tags_s2_route_q == ROUTE_READ);",
     "assign be_cmd_read = (tags_s2_route_q == ROUTE_WRITE);",
     "nd_tags", "dispatch_route", "dispatch_route", 16),
    ("flush_to_mailbox", DISPATCH,
     "wire tags_dec_flush_ok = tags_dec_common_ok &&",
     "wire tags_dec_flush_ok = 1'b0 && tags_dec_common_ok &&",
     "nd_tags", "mailbox_of_open_sqe", "mailbox_of_open_sqe", 16),
    ("held_twice", HELD,
     "tags_hold_take_dec[tag] = tags_hold_take_q && (tags_hold_take_tag_q == tag[TAG_W-1:0]);",
     "tags_hold_take_dec[tag] = 1'b0;",
     "nd_tags", "dispatch_of_open_sqe", "dispatch_of_open_sqe", 16),
    ("held_unreported", HELD,
     "wire [NUM_TAGS-1:0] tags_hold_ready = tags_hold_held_q & tags_hold_reported_q;",
     "wire [NUM_TAGS-1:0] tags_hold_ready = tags_hold_held_q;",
     "nd_tags", "dispatch_after_report", "dispatch_after_report", 16),
    ("report_kept", HELD,
     "tags_hold_reported_q <= (tags_hold_reported_q | tags_hold_first_dec) & ~tags_hold_take_dec;",
     "tags_hold_reported_q <= tags_hold_reported_q | tags_hold_first_dec;",
     "nd_tags", "dispatch_after_report", "dispatch_after_report", 16),
    ("held_func", HELD,
     "assign out_func = tags_hold_back_word[WORD_W-1-:FUNC_W];",
     "assign out_func = tags_hold_back_word[WORD_NLB_W+1+:FUNC_W];",
     "nd_tags", "dispatch_route", "inv_func", 16),
    ("record_local_sqid", RECORD,
     "ev_rdma_sc, new_local_sqid, new_func, new_cid, new_cqid, new_sqid",
     "ev_rdma_sc, new_func, new_local_sqid, new_cid, new_cqid, new_sqid",
     "nd_tags", "record_of_open_sqe", "inv_func", 16),
    ("no_req_max", DECIDE,
     "lim_w3        <= (max_w2 < rem_sat_w2) ? max_w2 : rem_sat_w2;",
     "lim_w3        <= rem_sat_w2;",
     "nd_ptrwalk", "segment_within_req_max", "segment_within_req_max"),
    ("walk_func_from_regs", WALKER,
     "wire [FUNC_W-1:0] op_func_w0 = tags_ok_w0 ? tags_load_func : regs_load_func;",
     "wire [FUNC_W-1:0] op_func_w0 = regs_load_func;",
     "nd_ptrwalk", "segment_func", "segment_func"),
    ("whole_page_room", SIZE,
     "wire [SEG_W-1:0] room_w3 = PAGE_BYTES - {1'b0, off_w3};",
     "wire [SEG_W-1:0] room_w3 = PAGE_BYTES;",
     "nd_ptrwalk", "segment_within_page", "segment_within_page"),
    ("whole_page_buffer", SIZE,
     "wire [SEG_W-1:0] room_w3 = PAGE_BYTES - {1'b0, off_w3};",
     "wire [SEG_W-1:0] room_w3 = PAGE_BYTES;",
     "nd_buffer", "segment_in_buffer", "segment_in_buffer"),
    ("second_page_from_first", DECIDE,
     "src_addr_w2 = st_w2[WS_FA_LSB+:ADDR_W];",
     "src_addr_w2 = st_w2[WS_CUR_ADDR_LSB+:ADDR_W];",
     "nd_buffer", "direct_in_buffer", "segment_in_buffer"),
    ("retire_without_b", TRACK,
     "wire retire = wdma_bvalid && trk_valid;",
     "wire retire = trk_valid;",
     "nd_wdma", "finish_after_data", "finish_after_data", 16),
    ("finish_every_burst", TRACK,
     "wire retire_fin = retire && (head_last || head_fin || end_at_head);",
     "wire retire_fin = retire;",
     "nd_wdma", "write_of_open_command", "write_of_open_command", 16),
    ("write_func_bit", PACK,
     "      sg_func_q <= seg_func;",
     "      sg_func_q <= {seg_func[5:1], 1'b0};",
     "nd_wdma", "write_func", "write_func", 16),
    ("prp_entry_next", PIPE,
     "wire [2:0] qsel_w1 = walk_sgl_w1 ? {ridx_w1[1:0], 1'b0} - {2'd0, phase_w1} : ridx_w1;",
     "wire [2:0] qsel_w1 = walk_sgl_w1 ? {ridx_w1[1:0], 1'b0} - {2'd0, phase_w1} : ridx_w1 + 1'b1;",
     "nd_buffer", "lists_in_buffer", "segment_in_buffer"),
    ("chain_as_data", SIZE,
     "wire prp_page_end_w3 = (fa_w3[PAGE_SHIFT-1:LINE_SHIFT] == {(PAGE_SHIFT - LINE_SHIFT) {1'b1}});",
     "wire prp_page_end_w3 = 1'b0;",
     "nd_buffer", "chain_in_buffer", "segment_in_buffer"),
    ("chain_line_skipped", DECIDE,
     "nst_w2[WS_FA_LSB+:ADDR_W] = prp_entry_w2;",
     "nst_w2[WS_FA_LSB+:ADDR_W] = prp_entry_w2 | 64'h40;",
     "nd_buffer", "chain_in_buffer", "segment_in_buffer"),
    ("bucket_as_data", DECIDE,
     "src_bucket_w2 = (desc_type_w2 == SGL_TYPE_BUCKET);",
     "src_bucket_w2 = 1'b0;",
     "nd_buffer", "lists_in_buffer", "segment_in_buffer"),
    ("bucket_written", PACK,
     "wire seg_drop = seg_bucket || seg_err ||",
     "wire seg_drop = seg_err ||",
     "nd_buffer", "write_in_buffer", "write_in_buffer"),
    ("segment_longer", PACK,
     "sg_left_q    <= seg_len;",
     "sg_left_q    <= seg_len + 13'd4;",
     "nd_buffer", "write_in_buffer", "write_in_buffer"),
    ("page_skipped", SIZE,
     "wire [UP_W:0] page_next_w3 = page_same_w3 + 1'b1;",
     "wire [UP_W:0] page_next_w3 = page_same_w3 + 2'd2;",
     "nd_buffer", "lists_in_buffer", "segment_in_buffer"),
    ("irq_func_of_answer", IRQ,
     "assign irq_awuser  = irq_msg_func;",
     "assign irq_awuser  = regs_tbl_rd_func;",
     "nd_irq", "message_func", "message_func"),
    ("fetch_func_of_answer", SQFETCH,
     "      f2_func_q   <= sz_func_q;",
     "      f2_func_q   <= qctx_sf_owner;",
     "nd_sqfetch", "fetch_func", "fetch_func"),
    ("fetch_page_carry", SQFETCH,
     "wire [PAGE_HI_W-1:0] f2_page_hi = f2_page_lo_q[PAGE_OFS_W] ? f2_page_hi_inc_q : f2_page_hi_q;",
     "wire [PAGE_HI_W-1:0] f2_page_hi = f2_page_hi_inc_q;",
     "nd_sqfetch", "fetch_in_ring", "fetch_in_ring"),
    ("irq_masked_leaves", IRQ,
     "assign irq_awvalid = irq_head_valid && !irq_msg_masked && irq_trk_room && irq_wq_in_ready;",
     "assign irq_awvalid = irq_head_valid && irq_trk_room && irq_wq_in_ready;",
     "nd_irq", "message_func", "message_of_answer"),
    ("cqe_page_func", CQ,
     "{1'b0, cq_tail_c2[QPTR_W-1:SLOT_LO_W]};",
     "{1'b0, cq_tail_c2[QPTR_W-1:SLOT_LO_W]} + 1'b1;",
     "nd_cq_func", "cqe_addr_in_ring", "cqe_addr_in_ring"),
    ("cqe_func_of_answer", CQ,
     "      cq_owner_c2 <= cq_owner_eff_c1;",
     "      cq_owner_c2 <= qctx_cq_owner;",
     "nd_cq_func", "cqe_func", "cqe_func"),
]

# An induction gives no counterexample step, so the property of an induction
# task also runs alone, without the invariants, as a BMC of this depth unless
# its row gives one.
ALONE_DEPTH = 24


def task_config(text, task):
    """The sections of an .sby file as the named task sees them."""
    sections = {}
    name = None
    for line in text.splitlines():
        if line.startswith("[") and line.endswith("]"):
            name = line[1:-1]
            sections[name] = []
        elif name is not None and line.strip() and not line.startswith("#"):
            sections[name].append(line)
    tags = {task}
    for line in sections.get("tasks", []):
        words = line.split()
        if words and words[0] == task:
            tags.update(words[1:])
    chosen = {}
    for name, lines in sections.items():
        chosen[name] = []
        for line in lines:
            match = re.match(r"^(~?)([\w ]+):\s?(.*)$", line)
            if match and name != "tasks":
                wanted = set(match.group(2).split())
                if bool(match.group(1)) == bool(wanted & tags):
                    continue
                line = match.group(3)
            chosen[name].append(line)
    return chosen


def alone_config(text, task, prop, depth):
    chosen = task_config(text, task)
    script = []
    for line in chosen["script"]:
        if line.startswith("delete "):
            top = line.split()[1].split("/")[0]
            line = f"delete {top}/t:$check {top}/{prop} {top}/*.{prop} %u %d"
        script.append(line)
    return "\n".join(["[options]", "vcd off", "mode bmc", f"depth {depth}", "",
                      "[engines]", "smtbmc yices", "", "[script]"] + script) + "\n"


def file_list(copy, proof):
    lines = [f"--dir-prefix {copy}/", f"-I {copy}/rtl/include", f"-I {copy}/rtl/ptrwalk"]
    lines += [f"-f {copy}/{name}" for name in ["rtl/common/common.f"] + LISTS[proof]]
    lines += [f"{copy}/formal/nd_fv_queues.sv", f"{copy}/formal/{proof}_fv.sv"]
    (copy / f"{proof}.f").write_text("\n".join(lines) + "\n")


def run_sby(copy, sby, task, folder):
    log = copy / f"{folder}.log"
    command = ["timeout", str(TIMEOUT), "sby", "-f", "-d", f"../{folder}", sby]
    if task:
        command.append(task)
    with open(log, "w") as handle:
        code = subprocess.call(command, cwd=copy / "formal", stdout=handle, stderr=subprocess.STDOUT)
    status = "TIMEOUT" if code == 124 else "ERROR"
    status_file = copy / folder / "status"
    if code != 124 and status_file.exists():
        status = status_file.read_text().split()[0]
    step = "-"
    for trace in sorted((copy / folder).glob("engine_*/trace*.yw")):
        if "induct" in trace.name:
            continue
        step = str(len(json.loads(trace.read_text())["steps"]) - 1)
        break
    seconds = re.findall(r"Elapsed clock time.*\((\d+)\)", log.read_text())
    return status, step, seconds[0] if seconds else "?"


def run_fault(fault):
    name, path, old, new, proof, task, prop = fault[:7]
    depth = fault[7] if len(fault) > 7 else None
    copy = OUT / name
    if copy.exists():
        shutil.rmtree(copy)
    for folder in ["rtl", "dv/sim", "formal"]:
        shutil.copytree(ROOT / folder, copy / folder)
    target = copy / path
    text = target.read_text()
    if text.count(old) != 1:
        return f"{name:20} {prop:26} line not found once in {path}"
    target.write_text(text.replace(old, new))
    file_list(copy, proof)
    # A VCD of the large RAM models takes minutes to write, and the step
    # comes from the witness trace.
    sby = copy / "formal" / f"{proof}.sby"
    sby.write_text(sby.read_text().replace("[options]\n", "[options]\nvcd off\n", 1))
    induction = "mode prove" in "\n".join(task_config(sby.read_text(), task)["options"])
    if depth and not induction:
        config = re.sub(rf"^({task}: )?depth \d+$", rf"\g<1>depth {depth}",
                        sby.read_text(), flags=re.M)
        sby.write_text(config)

    status, step, seconds = run_sby(copy, f"{proof}.sby", task, "task")
    result = f"{name:20} {proof} {task:24} depth {depth or '-':3} {status:8} step {step:3} ({seconds} s)"
    if induction:
        alone = alone_config(sby.read_text(), task, prop, depth or ALONE_DEPTH)
        (copy / "formal" / "alone.sby").write_text(alone)
        status, step, seconds = run_sby(copy, "alone.sby", None, "alone")
        result += f", {prop} alone: {status} step {step} ({seconds} s)"
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    chosen = [f for f in FAULTS if not args.names or f[0] in args.names]
    OUT.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for line in pool.map(run_fault, chosen):
            print(line, flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
