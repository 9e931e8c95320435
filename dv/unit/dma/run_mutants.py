#!/usr/bin/env python3
# ============================================================================
# run_mutants.py  Planted-fault runs of the DMA unit testbench
# ============================================================================
"""Plants one fault at a time in a copy of the sources and runs tb_dma.

Each fault is a text replacement in one RTL file. The copy is built with
Verilator without the design's own assertions, so that a fault counts as
caught only when the testbench itself fails. Usage:

    dv/unit/dma/run_mutants.py BUILD_DIR [NAME ...]
"""

import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

REPO = pathlib.Path(__file__).resolve().parents[3]

MUTANTS = [
    ("strobe_start", "cpr_dma_st.sv",
     "if (fm_burst.first && (fm_beat_r == '0) && (ofs_t'(i) < fm_burst.ofs)) begin",
     "if (1'b0) begin"),
    ("strobe_end", "cpr_dma_st.sv",
     "(ofs_t'(i) >= fm_burst.end_ofs)) begin", "(ofs_t'(i) > fm_burst.end_ofs)) begin"),
    ("store_carry", "cpr_dma_st.sv", "      prev_r <= rb_data;", "      prev_r <= '0;"),
    ("w_before_aw", "cpr_dma_st.sv", "(fm_started_r || (aw_count_r != '0))", "1'b1"),
    ("load_padding", "cpr_dma_rd.sv",
     "a_keep[i] = (a_desc.tail == '0) || (ofs_t'(i) < a_desc.tail);", "a_keep[i] = 1'b1;"),
    ("load_extra_word", "cpr_dma_rd.sv",
     "assign a_extra        = (a_desc.ofs != '0) && a_row_last && a_desc.extra_word;",
     "assign a_extra        = 1'b0;"),
    ("load_gnext", "cpr_dma_rd.sv",
     "gnext_r[a_id_r] <= a_main ? a_base_inc : a_base;", "gnext_r[a_id_r] <= a_base_inc;"),
    ("fetch_clobbers_carry", "cpr_dma_rd.sv",
     "if (a_valid_r && !a_desc.fetch) begin", "if (a_valid_r) begin"),
    ("read_err_dropped", "cpr_dma_rd.sv",
     "assign a_err_push = a_retire_burst && a_error && !a_desc.fetch;",
     "assign a_err_push = 1'b0;"),
    ("read_err_on_fetch", "cpr_dma_rd.sv",
     "assign a_err_push = a_retire_burst && a_error && !a_desc.fetch;",
     "assign a_err_push = a_retire_burst && a_error;"),
    ("read_err_last_resp", "cpr_dma_rd.sv",
     "assign a_err_resp = (err_r[a_id_r] != AXI_RESP_OKAY) ? err_r[a_id_r] : a_resp_r;",
     "assign a_err_resp = a_resp_r;"),
    ("fetch_last", "cpr_dma_rd.sv",
     "o_fetch_rsp.last <= a_last_r && a_desc.fetch_last;", "o_fetch_rsp.last <= a_last_r;"),
    ("fetch_resp", "cpr_dma_rd.sv",
     "o_fetch_rsp.resp <= a_resp_r;", "o_fetch_rsp.resp <= AXI_RESP_OKAY;"),
    ("read_limit", "cpr_dma_rd.sv",
     "assign can_load      = !i_stop && (free_r != '0) &&",
     "assign can_load      = !i_stop &&"),
    ("fetch_ignores_stop", "cpr_dma_rd.sv",
     "assign can_load      = !i_stop &&", "assign can_load      = (free_r != '0) &&"),
    ("store_ignores_stop", "cpr_dma_wr.sv",
     "assign o_store_ready = !i_stop &&", "assign o_store_ready ="),
    ("write_err_tag", "cpr_dma_wr.sv",
     "assign b_err.tag  = b_desc.tag;", "assign b_err.tag  = '0;"),
    ("write_err_resp", "cpr_dma_wr.sv",
     "assign b_err.resp = b_resp_r;", "assign b_err.resp = AXI_RESP_SLVERR;"),
    ("load_release_early", "cpr_dma_track.sv",
     "(reads_r[s] == '0) && (words_r[s] == '0)", "(reads_r[s] == '0)"),
    ("store_release_early", "cpr_dma_track.sv",
     "(store_r[s] ? (gbreads_r[s] == '0) :", "(store_r[s] ? 1'b1 :"),
    ("store_complete_early", "cpr_dma_track.sv",
     "can_complete[s] = valid_r[s] && released_r[s] && (writes_r[s] == '0);",
     "can_complete[s] = valid_r[s] && released_r[s];"),
    ("rotation_per_burst", "cpr_dma_split.sv",
     "end else if (handshake && first_r) begin\n      rot_r", "end else if (handshake) begin\n      rot_r"),
    ("rotation_kept_on_abort", "cpr_dma_split.sv",
     "if (!i_rst_n || i_abort_done) begin", "if (!i_rst_n) begin"),
    ("skipped_beat", "cpr_dma_split.sv",
     "beat_r   <= {beat_r[BEAT_ADDR_W-1:LEN_W] + 1'b1, LEN_W'(0)};",
     "beat_r   <= {beat_r[BEAT_ADDR_W-1:LEN_W] + 1'b1, LEN_W'(1)};"),
    ("issue_during_abort", "cpr_dma_split.sv",
     "assign o_burst_valid     = row_valid_r && !i_abort && !row_r.drop;",
     "assign o_burst_valid     = row_valid_r && !row_r.drop;"),
    ("idle_ignores_writes", "cpr_dma.sv",
     "idle_r <= i_stop_req && quiet;", "idle_r <= i_stop_req && rd_idle;"),
]


def run(build: pathlib.Path, mutant) -> str:
    name, file, old, new = mutant
    work = build / name
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(REPO / "rtl", work / "rtl")
    shutil.copytree(REPO / "dv" / "unit" / "dma", work / "dv" / "unit" / "dma")
    path = work / "rtl" / "mem" / file
    text = path.read_text()
    if text.count(old) != 1:
        return f"{name}: pattern not found once in {file}"
    path.write_text(text.replace(old, new))
    build_cmd = ["verilator", "--binary", "--timing", "--no-assert", "-Wno-fatal", "-Wno-lint",
                 "--build-jobs", "2",
                 "-Wno-style", "-f", "dv/unit/dma/dma.f", "--top-module", "tb_dma",
                 "-Mdir", "obj", "-o", "vtb"]
    if subprocess.run(build_cmd, cwd=work, capture_output=True).returncode != 0:
        return f"{name}: build failed"
    result = subprocess.run(["./obj/vtb", "+seed=1"], cwd=work, capture_output=True, text=True,
                            timeout=600)
    failed = result.returncode != 0 or "PASS" not in result.stdout
    first = next((line for line in (result.stdout + result.stderr).splitlines()
                  if "Error" in line or "FAIL" in line), "")
    return f"{name}: {'caught' if failed else 'SURVIVED'}  {first[:110]}"


def main() -> int:
    if len(sys.argv) < 2:
        print(__doc__)
        return 2
    build = pathlib.Path(sys.argv[1]).resolve()
    build.mkdir(parents=True, exist_ok=True)
    chosen = [m for m in MUTANTS if len(sys.argv) == 2 or m[0] in sys.argv[2:]]
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        lines = list(pool.map(lambda m: run(build, m), chosen))
    for line in lines:
        print(line)
    survived = [line for line in lines if "caught" not in line]
    print(f"{len(lines) - len(survived)} of {len(lines)} planted faults caught")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
