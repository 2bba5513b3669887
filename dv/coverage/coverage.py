#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the shipped RTL under Verilator."""

import argparse
import fnmatch
import os
import queue
import re
import shlex
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
EXCLUSIONS = HERE / "exclusions.txt"
UNHIT = HERE / "unhit.txt"
ANON = "__vlAnonCG_"
TARGET = 90.0

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--timescale", "1ns/1ps", "--coverage-line", "--coverage-user",
    # Unoptimized C++ keeps the top-level builds short, and the runs below are short too
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]

TOP_SMALL = ["+define+JSH_SMALL", "-f", "rtl/jsh_small.f", "-f", "rtl/sim_macros.f", "-f", "dv/tb/tb.f"]
TOP_LARGE = ["-f", "rtl/jsh_large.f", "-f", "rtl/sim_macros.f", "-f", "dv/tb/tb.f"]
MACROS = ["-f", "rtl/sim_macros.f"]
LOOP = ["rtl/jsh_pkg.sv", "rtl/jsh_loop_tables_pkg.sv", "rtl/jsh_cal_tables_pkg.sv", "rtl/jsh_loop_pkg.sv", "rtl/common/jsh_ram_1r1w.sv",
        "rtl/common/jsh_reset_seen.sv", "rtl/jsh_cordic.sv", "rtl/jsh_loop_mul.sv", "rtl/jsh_loop_regs.sv", "rtl/jsh_loop_filter.sv",
        "rtl/jsh_loop_cn0.sv", "rtl/jsh_loop_cal.sv", "rtl/jsh_loop_units.sv", "rtl/jsh_loop_window.sv",
        "rtl/jsh_loop_calc.sv", "rtl/jsh_loop_proc.sv"]
SCHED = ["rtl/jsh_pkg.sv", "rtl/common/jsh_ram_1r1w.sv", "rtl/common/jsh_reset_seen.sv", "rtl/jsh_code_state_rom.sv",
         "rtl/jsh_sched_regs.sv", "rtl/jsh_sched_admit.sv", "rtl/jsh_sched_snapshot.sv", "rtl/jsh_sched_start.sv",
         "rtl/jsh_sched_cmd.sv", "rtl/jsh_sched_chan.sv", "rtl/jsh_sched_rr.sv", "rtl/jsh_sched_events.sv",
         "rtl/jsh_lane_sched.sv"]
MEANDER = ["rtl/jsh_pkg.sv", "rtl/jsh_mtm_pkg.sv", "rtl/common/jsh_sync_fifo.sv", "rtl/common/jsh_ram_1r1w.sv",
           "rtl/common/jsh_reset_seen.sv", "rtl/jsh_mtm_sync.sv", "rtl/jsh_mtm_symbol.sv", "rtl/jsh_mtm_regs.sv", "rtl/jsh_meander.sv"]
LIBRARY = ["rtl/jsh_pkg.sv", "rtl/common/jsh_reset_seen.sv", "rtl/common/jsh_sync_fifo.sv", "rtl/common/jsh_ram_1r1w.sv"]
ACQ = ["rtl/jsh_pkg.sv", "rtl/jsh_acq_pkg.sv", "rtl/jsh_acq_tables_pkg.sv", "rtl/common/jsh_reset_seen.sv",
       "rtl/common/jsh_sync_fifo.sv", "rtl/common/jsh_ram_1r1w.sv", "rtl/common/jsh_ram_sp.sv", "rtl/jsh_acq_regs.sv",
       "rtl/jsh_acq_capture.sv", "rtl/jsh_acq_readback.sv", "rtl/jsh_acq_mixer.sv", "rtl/jsh_acq_resampler.sv",
       "rtl/jsh_acq_bb_ram.sv", "rtl/jsh_acq_front.sv", "rtl/jsh_axi_master.sv"]
CORR = ["rtl/jsh_pkg.sv", "rtl/jsh_acq_pkg.sv", "rtl/jsh_fft_corr_pkg.sv", "rtl/common/jsh_reset_seen.sv",
        "rtl/common/jsh_sync_fifo.sv", "rtl/common/jsh_ram_1r1w.sv", "rtl/jsh_fft_corr_code_rom.sv",
        "rtl/jsh_fft_corr_code.sv", "rtl/jsh_fft_corr_phase_rom.sv",
        "rtl/jsh_fft_corr_mul.sv", "rtl/jsh_fft_corr_acc.sv", "rtl/jsh_fft_corr_peak.sv",
        "rtl/jsh_fft_corr_merge.sv", "rtl/jsh_fft_corr_writer.sv", "rtl/jsh_fft_corr.sv",
        "rtl/jsh_fft_twiddle_rom.sv", "rtl/jsh_fft_bf.sv", "rtl/jsh_fft_twiddle.sv", "rtl/jsh_fft.sv"]
# The notch sits in the sample input, so its files join that build once they exist, packages first
NOTCH = sorted((str(path.relative_to(ROOT)) for path in ROOT.glob("rtl/jsh_notch*.sv")),
               key=lambda name: (not name.endswith("_pkg.sv"), name))
SAMPLE_IN = ["rtl/jsh_pkg.sv", "rtl/common/jsh_sync.sv", "rtl/common/jsh_reset_seen.sv", "rtl/common/jsh_reset_handshake.sv",
             "rtl/common/jsh_async_fifo.sv", "rtl/common/jsh_ram_sp.sv", "rtl/macros/fakeram_256x64.sv",
             "rtl/jsh_sample_fmt.sv", "rtl/jsh_agc.sv", "rtl/jsh_sample_ring.sv", "rtl/jsh_blanker.sv", *NOTCH,
             "rtl/jsh_sample_in_regs.sv", "rtl/jsh_sample_in.sv"]
CAL = ["rtl/jsh_pkg.sv", "rtl/jsh_cal_tables_pkg.sv", "rtl/common/jsh_reset_seen.sv"]
UNIT_LIB = ["+incdir+dv/unit/lib", "dv/unit/lib/jsh_reg_if.sv", "dv/unit/lib/jsh_axil_if.sv", "dv/unit/lib/jsh_wsrc_if.sv",
            "dv/unit/lib/jsh_unit_tb_pkg.sv"]
# Sample input testbenches that check against the reference model
MODEL_TB = ["+incdir+dv/tb", "+incdir+dv/model", "dv/model/jsh_model_pkg.sv", *UNIT_LIB]

# Builds: top module and sources, from the repository root
BUILDS = {
    "top_small": ("tb", TOP_SMALL),
    "top_large": ("tb", TOP_LARGE),
    "sched": ("tb_sched", MACROS + SCHED + UNIT_LIB + ["dv/unit/sched/tb_sched.sv"]),
    "loop": ("tb", MACROS + LOOP + UNIT_LIB + ["dv/unit/loop/tb_loop.sv"]),
    "meander": ("tb_meander", MACROS + MEANDER + UNIT_LIB + ["+incdir+dv/model", "dv/model/jsh_model_pkg.sv",
                                         "dv/unit/meander/tb_meander.sv"]),
    "lane": ("tb_lane", ["rtl/jsh_pkg.sv", "rtl/common/jsh_reset_seen.sv", "rtl/jsh_sincos_rom.sv", "rtl/jsh_lane_dp.sv", "rtl/jsh_lane_fetch.sv",
                         "rtl/jsh_lane_events.sv", "rtl/jsh_corr_lane.sv",
                         "dv/unit/lane/lane_ref_pkg.sv", "dv/unit/lane/tb_lane.sv"]),
    "nco": ("tb_nco", ["rtl/jsh_pkg.sv", "rtl/common/jsh_reset_seen.sv", "rtl/jsh_bias_table.sv", "rtl/jsh_nco_words.sv", "rtl/jsh_nco_bank.sv",
                       *UNIT_LIB, "dv/unit/nco/tb_nco.sv"]),
    "meas": ("tb_meas", MACROS + LIBRARY + ["rtl/jsh_tic_gen.sv", "rtl/jsh_rec_writer.sv", "rtl/jsh_rec_former.sv",
                                            "rtl/jsh_meas.sv", *UNIT_LIB, "dv/unit/meas/tb_meas.sv"]),
    "host_regs": ("tb_host_regs", MACROS + LIBRARY + ["rtl/jsh_host_regs.sv", *UNIT_LIB, "dv/unit/host/tb_host_regs.sv"]),
    "axi_master": ("tb_axi_master", MACROS + LIBRARY + ["rtl/jsh_axi_master.sv", "dv/unit/host/tb_axi_master.sv"]),
    "sample_in": ("tb", SAMPLE_IN + UNIT_LIB + ["dv/unit/sample_in/tb_sample_in.sv"]),
    "notch": ("tb", SAMPLE_IN + ["+incdir+dv/unit/notch"] + MODEL_TB + ["dv/unit/notch/tb_notch.sv"]),
    "blanker": ("tb", SAMPLE_IN + ["+incdir+dv/unit/blanker"] + MODEL_TB + ["dv/unit/blanker/tb_blanker.sv"]),
    "acq_front": ("tb_acq_front", MACROS + ACQ + UNIT_LIB + ["+incdir+dv/unit/acq_front", "dv/unit/acq_front/tb_acq_front.sv"]),
    "fft_corr": ("tb_fft_corr", MACROS + CORR + UNIT_LIB + ["dv/unit/fft_corr/tb_fft_corr.sv"]),
    "cal_seq": ("tb_cal_seq", CAL + ["rtl/jsh_cal_phase.sv", "rtl/jsh_cal_port_owner.sv", "rtl/jsh_cal_config.sv",
                                     "rtl/jsh_cal_results.sv", "rtl/jsh_cal_markers.sv", "rtl/jsh_cal_batch.sv",
                                     "rtl/jsh_cal_outcome.sv", "rtl/jsh_cal_commit.sv",
                                     "rtl/jsh_cal_requests.sv", "rtl/jsh_cal_run.sv",
                                     "rtl/jsh_cal_seq.sv", *UNIT_LIB, "dv/unit/cal/tb_cal_seq.sv"]),
    "cal_gen": ("tb_cal_gen", CAL + ["rtl/jsh_cal_sine_rom.sv", "rtl/common/jsh_sync.sv", "rtl/jsh_cal_gen.sv",
                                     "dv/unit/cal/tb_cal_gen.sv"]),
    "async_fifo": ("tb_async_fifo", ["rtl/common/jsh_sync.sv", "rtl/common/jsh_reset_seen.sv", "rtl/common/jsh_reset_handshake.sv",
                                     "rtl/common/jsh_async_fifo.sv", "dv/unit/common/tb_async_fifo.sv"]),
    "sync_fifo": ("tb_sync_fifo", MACROS + ["rtl/common/jsh_ram_1r1w.sv", "rtl/common/jsh_reset_seen.sv", "rtl/common/jsh_sync_fifo.sv",
                                            "dv/unit/common/sync_fifo_check.sv", "dv/unit/common/tb_sync_fifo.sv"]),
}

# Runs: name, build, plus arguments, time limit in seconds, and the commands that prepare the inputs
# and check the outputs where the testbench leaves that to a script
RUNS = [
    ("top_random_small", "top_small", ["+TEST=random", "+SEED=7", "+SIGNAL_MS=2"], 1800, None, None),
    ("top_registers_large", "top_large", ["+TEST=reg_back_to_back", "+SEED=1"], 300, None, None),
    ("sched", "sched", [], 600, None, None),
    ("loop_smoke", "loop", ["+test=smoke", "+seed=1"], 600, None, None),
    ("loop_cal", "loop", ["+test=cal", "+seed=1"], 600, None, None),
    ("meander_random", "meander", ["+TEST=random", "+SEED=2"], 600, None, None),
    ("lane_edges", "lane", ["+test=edges"], 600, None, None),
    ("lane_abandon", "lane", ["+test=abandon"], 600, None, None),
    ("nco", "nco", [], 600, None, None),
    ("meas", "meas", [], 600, None, None),
    ("host_regs", "host_regs", [], 300, None, None),
    ("axi_master", "axi_master", [], 300, None, None),
    ("sample_in_overrun", "sample_in", ["+TEST=overrun"], 300, None, None),
    ("sample_in_regs", "sample_in", ["+TEST=regs"], 300, None, None),
    # The notch cases of its own testbench, each against the model
    *[(f"notch_{case}", "notch", [f"+TEST={case}"], 900, None, None)
      for case in ("fixed", "adapt", "automatic", "saturation", "commit", "bypass", "break", "core_reset")],
    # The pulse blanker cases of its own testbench, which samples the blanker covergroups at the end
    *[(f"blanker_{case}", "blanker", [f"+TEST={case}"], 600, None, None)
      for case in ("edges", "merge", "level_step", "breaks", "resets", "commits", "one_bit", "regs",
                   "notch_pulses", "bypass")],
    ("acq_front_capture", "acq_front", ["+TEST=capture"], 600, None, None),
    ("acq_front_aborts", "acq_front", ["+TEST=aborts"], 600, None, None),
    ("acq_front_refusals", "acq_front", ["+TEST=refusals"], 600, None, None),
    ("acq_front_resets", "acq_front", ["+TEST=resets"], 600, None, None),
    ("acq_front_search_errors", "acq_front", ["+TEST=search_errors"], 600, None, None),
    # A tone search without the sample check of acq_check.py, because Verilator prints the signed
    # member i of bb_sample_t with the bits of q above it. The testbench's own checks still run,
    # and make test runs the sample check in the simulator.
    ("acq_front_search_16_late", "acq_front",
     ["+TEST=search", "+STIM={work}/search_16_late.stim", "+OUT={work}/search_16_late.out",
      "+READ_LATENCY_MIN=200", "+READ_LATENCY_MAX=250", "{prepared}"], 900,
     ["python3", "dv/unit/acq_front/acq_check.py", "stimulus", "--khz", "16368", "--ms", "1", "--mask", "000c",
      "--first", "-7", "--rate-scale", "1", "--out", "{work}/search_16_late"], None),
    ("fft_corr_found", "fft_corr", ["+case={work}/found.case", "+dump={work}/found.dump"], 900,
     ["python3", "dv/unit/fft_corr/fft_corr_case.py", "gen", "found", "{work}"],
     ["python3", "dv/unit/fft_corr/fft_corr_case.py", "check", "found", "{work}"]),
    ("cal_seq", "cal_seq", [], 600, None, None),
    ("cal_gen", "cal_gen", ["+log={work}/cal_gen_samples.log"], 600, None,
     ["python3", "dv/unit/cal/gen_check.py", "{work}/cal_gen_samples.log"]),
    ("async_fifo", "async_fifo", [], 300, None, None),
    ("sync_fifo", "sync_fifo", [], 300, None, None),
]

# Top-level tests of the test list, each run with the arguments of its entry there. One of these
# takes 5 to 9 minutes of CPU time, so a test joins only for bins that no other run reaches.
# The short directed tests (top_cmd_edges_small and the seven after it) stay out, because each
# took more than 2 minutes of CPU time here or failed under Verilator.
TOP_TESTS = [
    "top_constrained_small_1",
    "err_cmd_results_small",
    "err_admission_small",
    "err_record_slverr_small",
    "top_acq_abort_write_error_small",
]
TOP_LIMIT = 1800


def top_run(name):
    """A run of the top-level testbench from a test list entry: make -C dv/tb [-f tests/cal.mk]
    run or cal, with BUILD, TEST, SEED, PLUSARGS and the calibration settings."""
    entry = None
    for line in (ROOT / "dv" / "tests.list").read_text().splitlines():
        if line.split()[:1] == [name]:
            entry = line.split(None, 3)
    if entry is None or len(entry) < 4:
        raise ReadError(f"top-level test {name} is not in the test list")
    words = shlex.split(entry[3])
    calibration = words[:5] == ["make", "-C", "dv/tb", "-f", "tests/cal.mk"] and words[5:6] == ["cal"]
    if not calibration and words[:4] != ["make", "-C", "dv/tb", "run"]:
        raise ReadError(f"top-level test {name}: cannot run {entry[3]!r} in Verilator")
    first = 6 if calibration else 4
    if any("=" not in word for word in words[first:]):
        raise ReadError(f"top-level test {name}: cannot read {entry[3]!r}")
    settings = dict(word.split("=", 1) for word in words[first:])
    build = settings.get("BUILD", "small")
    if build not in ("small", "large"):
        raise ReadError(f"top-level test {name}: no build {build}")
    arguments = [f"+TEST={settings.get('TEST', 'one_channel')}", f"+SEED={settings.get('SEED', '1')}",
                 *settings.get("PLUSARGS", "").split()]
    prepare = None
    if calibration:
        arguments.append("{prepared}")
        prepare = ["make", "-s", "-C", "dv/tb", "-f", "tests/cal.mk", "cal_truth", "BUILD_DIR={work}",
                   *(word for word in words[first:] if not word.startswith("PLUSARGS="))]
    return (name, f"top_{build}", arguments, TOP_LIMIT, prepare, None)


# Units of the report, by file name
UNITS = [
    ("Common library", "rtl/common/*"),
    ("Sample input", "rtl/jsh_sample_*"),
    ("Sample input", "rtl/jsh_agc.sv"),
    ("Sample input", "rtl/jsh_notch*"),
    ("Pulse blanker", "rtl/jsh_blanker.sv"),
    ("Lane scheduler", "rtl/jsh_lane_sched.sv"),
    ("Lane scheduler", "rtl/jsh_sched_*"),
    ("Lane scheduler", "rtl/jsh_code_state_rom.sv"),
    ("Correlator lane", "rtl/jsh_corr_lane.sv"),
    ("Correlator lane", "rtl/jsh_lane_dp.sv"),
    ("Correlator lane", "rtl/jsh_lane_fetch.sv"),
    ("Correlator lane", "rtl/jsh_lane_events.sv"),
    ("Correlator lane", "rtl/jsh_sincos_rom.sv"),
    ("Slot NCO bank", "rtl/jsh_nco_*"),
    ("Slot NCO bank", "rtl/jsh_bias_table.sv"),
    ("Loop processor", "rtl/jsh_loop_*"),
    ("Loop processor", "rtl/jsh_cordic.sv"),
    ("Meander and time mark", "rtl/jsh_meander.sv"),
    ("Meander and time mark", "rtl/jsh_mtm_*"),
    ("Measurement", "rtl/jsh_meas.sv"),
    ("Measurement", "rtl/jsh_rec_*"),
    ("Measurement", "rtl/jsh_tic_gen.sv"),
    ("Host interface", "rtl/jsh_host_regs.sv"),
    ("Host interface", "rtl/jsh_axi_master.sv"),
    ("Acquisition front", "rtl/jsh_acq_*"),
    ("FFT correlator", "rtl/jsh_fft*"),
    ("Calibration", "rtl/jsh_cal_*"),
    ("Top and event chain", "rtl/jsh_top.sv"),
    ("Top and event chain", "rtl/jsh_event_merge.sv"),
    ("Packages", "rtl/*_pkg.sv"),
]


def unit_of(path):
    for unit, pattern in UNITS:
        if fnmatch.fnmatch(path, pattern):
            return unit
    return None


def unit_files(unit):
    return [path for path in sorted((ROOT / "rtl").rglob("*.sv"))
            if unit_of(str(path.relative_to(ROOT))) == unit]


def build_files():
    """RTL files of both shipped builds, from their file lists."""
    files = []
    for name in ("rtl/jsh_large.f", "rtl/jsh_small.f"):
        for line in (ROOT / name).read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            if line.endswith(".sv") and line not in files:
                files.append(line)
    return files


def shipped(path):
    return path.startswith("rtl/") and path.endswith(".sv")


# Build and run -----------------------------------------------------------

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def build(name, work, jobs, reuse=False):
    top, sources = BUILDS[name]
    folder = work / name
    log = work / f"{name}.build.log"
    if reuse and (folder / "sim").exists():
        say(f"build {name}: kept from an earlier run")
        return True
    command = VERILATOR + ["-j", str(jobs), "--top-module", top, "--Mdir", str(folder), "-o", "sim"] + sources
    start = time.monotonic()
    with open(log, "w") as out:
        try:
            status = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode
        except OSError as error:
            say(f"build {name}: FAIL ({error})")
            return False
    seconds = time.monotonic() - start
    if status != 0:
        say(f"build {name}: FAIL (exit {status}, {seconds:.0f} s), see {log}")
        return False
    say(f"build {name}: done in {seconds:.0f} s")
    return True


def run(name, build_name, arguments, limit, prepare, check, work):
    data = work / f"{name}.dat"
    log = work / f"{name}.log"
    data.unlink(missing_ok=True)
    start = time.monotonic()
    with open(log, "w") as out:
        try:
            # The plus arguments that the preparation prints stand in for {prepared}
            printed = []
            if prepare:
                prepared = subprocess.run([part.format(work=work) for part in prepare], cwd=ROOT,
                                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=limit, text=True)
                out.write(prepared.stdout)
                if prepared.returncode != 0:
                    say(f"run {name}: FAIL (preparation exit {prepared.returncode}), see {log}")
                    return None
                printed = [word for word in prepared.stdout.split() if re.match(r"\+[A-Za-z_]", word)]
            expanded = []
            for argument in arguments:
                expanded += printed if argument == "{prepared}" else [argument.format(work=work)]
            command = [str(work / build_name / "sim"), f"+verilator+coverage+file+{data}",
                       "+verilator+seed+1"] + expanded
            status = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, timeout=limit,
                                    stdin=subprocess.DEVNULL).returncode
            if check and status == 0:
                out.flush()
                status = subprocess.run([part.format(work=work) for part in check], cwd=ROOT, stdout=out,
                                        stderr=subprocess.STDOUT, timeout=limit).returncode
        except subprocess.TimeoutExpired:
            say(f"run {name}: FAIL (time-out after {limit} s)")
            return None
        except OSError as error:
            say(f"run {name}: FAIL ({error})")
            return None
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace")
    passed = re.search(r"^\s*PASS", text, re.M) and not re.search(r"^\s*FAIL", text, re.M)
    if status != 0 or not passed:
        say(f"run {name}: FAIL (exit {status}, {seconds:.0f} s), see {log}")
        return None
    if not data.exists():
        say(f"run {name}: FAIL, no coverage data written")
        return None
    cpu = re.search(r"^- Verilator: cpu ([\d.]+) s", text, re.M)
    say(f"run {name}: pass in {seconds:.0f} s" + (f", {float(cpu.group(1)):.0f} s of CPU" if cpu else ""))
    return data


def run_all(work, jobs, runs, reuse):
    builds = sorted({entry[1] for entry in runs}, key=lambda name: not name.startswith("top"))
    results = {}
    failed = []
    tasks = queue.PriorityQueue()
    order = iter(range(1 << 30))
    lock = threading.Lock()
    left = [len(builds) + len(runs)]

    # A run goes ahead of every waiting build, so the data of early builds is in while later ones compile
    def finished_build(name, passed):
        if not passed:
            failed.append(f"build {name}")
        for entry in runs:
            if entry[1] == name:
                if passed:
                    tasks.put((0, next(order), "run", entry))
                else:
                    done_one()

    def done_one():
        with lock:
            left[0] -= 1
            if left[0] == 0:
                for _ in range(jobs):
                    tasks.put((2, next(order), "stop", None))

    def worker():
        while True:
            _, _, kind, item = tasks.get()
            if kind == "stop":
                return
            if kind == "build":
                # The top-level builds are the longest, so they compile with more jobs
                passed = build(item, work, max(2, jobs // 2) if item.startswith("top") else 1, reuse)
                finished_build(item, passed)
            else:
                data = run(item[0], *item[1:], work)
                if data is None:
                    failed.append(f"run {item[0]}")
                else:
                    results[item[0]] = data
            done_one()

    if not runs:
        return results, ["no run selected"]
    for name in builds:
        tasks.put((1, next(order), "build", name))
    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return results, failed


# Coverage data -------------------------------------------------------------

POINT = re.compile(r"^C '(.*)' (\d+)$")


class ReadError(Exception):
    pass


def parse_point(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise ReadError(f"field without a value: {item!r}")
        key, value = item.split("\x02", 1)
        fields[key] = value
    return fields


def normal_path(path):
    full = Path(path) if os.path.isabs(path) else ROOT / path
    try:
        return os.path.relpath(os.path.normpath(full), ROOT)
    except ValueError:
        return path


def read_data(files):
    """Points merged over runs and instances: (file, line, column, type, kind) -> hits, lines spanned,
    and covergroup bins: (group, point.bin) -> hits, kind of bin."""
    points = defaultdict(lambda: [0, set()])
    bins = defaultdict(lambda: [0, ""])
    users = defaultdict(int)
    for path in files:
        with open(path, encoding="utf-8", errors="strict") as data:
            lines = data.read().splitlines()
        if not lines or not lines[0].startswith("# SystemC::Coverage"):
            raise ReadError(f"{path}: not a Verilator coverage file")
        for number, line in enumerate(lines[1:], 2):
            match = POINT.match(line)
            if not match:
                raise ReadError(f"{path}:{number}: cannot read {line[:80]!r}")
            fields = parse_point(match.group(1))
            hits = int(match.group(2))
            kind = fields.get("t")
            if kind in ("line", "branch"):
                try:
                    file = normal_path(fields["f"])
                    first = int(fields["l"])
                    key = (file, first, int(fields["n"]), kind, fields.get("o", ""))
                except (KeyError, ValueError) as error:
                    raise ReadError(f"{path}:{number}: point without file, line or column ({error})")
                entry = points[key]
                entry[0] += hits
                entry[1].update(spanned(fields.get("S", str(first))))
            elif kind == "covergroup":
                page = fields.get("page", "")
                name = fields.get("h", "")
                if not page.startswith("v_covergroup/") or not name:
                    raise ReadError(f"{path}:{number}: covergroup bin without a name")
                # A covergroup declared in a class is named __vlAnonCG_<name> in the data
                group = page.split("/", 1)[1].replace(ANON, "")
                name = name.replace(ANON, "")
                if not name.startswith(group + "."):
                    raise ReadError(f"{path}:{number}: bin {name} outside its covergroup {group}")
                entry = bins[(group, name[len(group) + 1:])]
                entry[0] += hits
                entry[1] = fields.get("bin_type", "")
            elif kind == "user":
                users[(normal_path(fields.get("f", "?")), fields.get("h", "?"))] += hits
            elif kind == "toggle":
                continue
            else:
                raise ReadError(f"{path}:{number}: unknown point type {kind!r}")
    return points, bins, users


def spanned(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


# Exclusions ----------------------------------------------------------------


def read_exclusions():
    """Each line: file pattern | what | reason. What is '*' for the whole file, 'ifndef SYNTHESIS' for
    the checker blocks, 'generated table' for the case items of a generated table, or text that the
    excluded source lines contain."""
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 3 or not all(parts):
            raise ReadError(f"{EXCLUSIONS.name}:{number}: needs a file, what and a reason")
        rules.append({"files": parts[0], "what": parts[1], "reason": parts[2], "line": number, "used": 0})
    return rules


def table_lines(text):
    """Lines between case and endcase of a file that its generator wrote."""
    lines = set()
    if not text.startswith("// Generated by"):
        return lines
    inside = False
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if stripped.startswith("case ("):
            inside = True
        elif stripped.startswith("endcase"):
            inside = False
        elif inside:
            lines.add(number)
    return lines


def checker_lines(text):
    """Lines inside `ifndef SYNTHESIS blocks, which synthesis never sees."""
    lines = set()
    depth = 0
    inside = 0
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            depth += 1
            if stripped.startswith("`ifndef SYNTHESIS") and not inside:
                inside = depth
        elif stripped.startswith("`else") or stripped.startswith("`elsif"):
            # The other arm of the block is what synthesis reads
            if inside == depth:
                lines.add(number)
                inside = 0
        elif stripped.startswith("`endif"):
            if inside == depth:
                lines.add(number)
                inside = 0
            depth -= 1
        if inside:
            lines.add(number)
    return lines


class Excluder:
    def __init__(self, rules):
        self.rules = rules
        self.sources = {}

    def source(self, file):
        if file not in self.sources:
            path = ROOT / file
            text = path.read_text(errors="replace") if path.exists() else ""
            self.sources[file] = (text.splitlines(), checker_lines(text), table_lines(text))
        return self.sources[file]

    def file_rule(self, file):
        for rule in self.rules:
            if rule["what"] == "*" and fnmatch.fnmatch(file, rule["files"]):
                return rule
        return None

    def rule_for(self, file, line):
        text, checkers, tables = self.source(file)
        for rule in self.rules:
            if not fnmatch.fnmatch(file, rule["files"]):
                continue
            what = rule["what"]
            if what == "*":
                return rule
            if what == "ifndef SYNTHESIS":
                if line in checkers:
                    return rule
            elif what == "generated table":
                if line in tables:
                    return rule
            elif 0 < line <= len(text) and what in text[line - 1]:
                return rule
        return None


# Report --------------------------------------------------------------------


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(points, bins, users, rules, subset, work, builds):
    excluder = Excluder(rules)
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: [0, 0])
    uncovered = defaultdict(list)
    excluded = defaultdict(lambda: [0, 0])
    unmapped = set()

    for (file, first, column, kind, comment), (hits, span) in points.items():
        if not shipped(file):
            continue
        rule = excluder.file_rule(file)
        if rule:
            rule["used"] += 1
            continue
        unit = unit_of(file)
        if unit is None:
            unmapped.add(file)
            continue
        if kind == "branch":
            rule = excluder.rule_for(file, first)
            if rule:
                rule["used"] += 1
                excluded[unit][1] += 1
                continue
            branches[unit][1] += 1
            if hits:
                branches[unit][0] += 1
            else:
                uncovered[file].append(f"{first}: branch {comment}")
        for line in span:
            rule = excluder.rule_for(file, line)
            if rule:
                rule["used"] += 1
                continue
            lines[(file, unit)][line] = max(lines[(file, unit)][line], 1 if hits else 0)

    line_totals = defaultdict(lambda: [0, 0])
    for (file, unit), numbers in lines.items():
        line_totals[unit][0] += sum(numbers.values())
        line_totals[unit][1] += len(numbers)
        for line, hit in sorted(numbers.items()):
            if not hit:
                uncovered[file].append(f"{line}: line")

    ok = True
    units = sorted(set(unit for unit, _ in UNITS), key=[unit for unit, _ in UNITS].index)
    print()
    print(f"{'Unit':24} {'Lines':>15} {'':>7} {'Branches':>15} {'':>7}")
    all_lines = [0, 0]
    all_branches = [0, 0]
    below = []
    for unit in units:
        line_hit, line_total = line_totals[unit]
        branch_hit, branch_total = branches[unit]
        if line_total == 0 and branch_total == 0:
            # The packages may hold nothing but types and constants, and a unit may not exist yet
            if not subset and unit != "Packages" and unit_files(unit):
                print(f"{unit:24} no coverage data")
                ok = False
            continue
        all_lines[0] += line_hit
        all_lines[1] += line_total
        all_branches[0] += branch_hit
        all_branches[1] += branch_total
        line_figure = percent(line_hit, line_total)
        branch_figure = percent(branch_hit, branch_total)
        mark = ""
        if line_figure < TARGET or branch_figure < TARGET:
            mark = "  below 90%"
            below.append(unit)
        print(f"{unit:24} {line_hit:7}/{line_total:<7} {line_figure:6.1f}% {branch_hit:7}/{branch_total:<7} "
              f"{branch_figure:6.1f}%{mark}")
    line_figure = percent(*all_lines)
    branch_figure = percent(*all_branches)
    print(f"{'Total':24} {all_lines[0]:7}/{all_lines[1]:<7} {line_figure:6.1f}% {all_branches[0]:7}/"
          f"{all_branches[1]:<7} {branch_figure:6.1f}%")
    if unmapped:
        print("files of no unit: " + ", ".join(sorted(unmapped)))
        ok = False
    measured = {file for file, _ in lines} | {file for file, _, _, _, _ in points}
    unmeasured = []
    for file in build_files():
        if file in measured or file.endswith("_pkg.sv"):
            continue
        rule = excluder.file_rule(file)
        if rule:
            rule["used"] += 1
            continue
        unmeasured.append(file)
    if unmeasured and not subset:
        print("FAIL: files of the builds without coverage data: " + ", ".join(unmeasured))
        ok = False

    with open(REPORT_DIR / "uncovered.txt", "w") as out:
        for file in sorted(uncovered):
            for item in uncovered[file]:
                out.write(f"{file}:{item}\n")

    ok = cover_points(bins, rules, users, work, builds, subset) and ok
    for rule in rules:
        if not rule["used"]:
            print(f"exclusion on line {rule['line']} matches nothing: {rule['files']} | {rule['what']}")

    print()
    if line_figure < TARGET or branch_figure < TARGET:
        print(f"FAIL: total line coverage {line_figure:.1f}% and branch coverage {branch_figure:.1f}%, "
              f"target {TARGET:.0f}%")
        return False
    if below:
        print("FAIL: units below 90%: " + ", ".join(below))
        ok = False
    print(f"uncovered lines and branches in {REPORT_DIR / 'uncovered.txt'}")
    return ok


# Covergroup bins ------------------------------------------------------------

# Kinds of bin in the data that are not coverage goals
NOT_GOALS = {"ignore", "illegal", "default"}


def read_unhit():
    """Bins that a test could hit but no run of the list does: bin pattern | reason."""
    entries = []
    for number, line in enumerate(UNHIT.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 2 or not all(parts):
            raise ReadError(f"{UNHIT.name}:{number}: needs a bin pattern and a reason")
        entries.append({"what": parts[0], "reason": parts[1], "line": number, "used": 0, "hit": []})
    return entries


def declared_covergroups():
    """Covergroup names of the testbench sources, with those that set at_least."""
    names = {}
    for path in sorted((ROOT / "dv").rglob("*.sv*")):
        text = re.sub(r"//[^\n]*", "", path.read_text(errors="replace"))
        for match in re.finditer(r"\bcovergroup\s+(\w+)(.*?)\bendgroup\b", text, re.S):
            names.setdefault(match.group(1), []).append(
                (str(path.relative_to(ROOT)), "at_least" in match.group(2)))
    return names


def ignored_constructs(work, builds):
    """Covergroup parts that Verilator warned it leaves out, from the build logs."""
    found = []
    for name in builds:
        log = work / f"{name}.build.log"
        if not log.exists():
            found.append(f"{name}: no build log")
            continue
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("%Warning-COVERIGN"):
                found.append(line.split(": ", 1)[-1].strip())
    return sorted(set(found))


def cover_points(bins, rules, users, work, builds, subset):
    print()
    ok = True

    # A construct that Verilator skips leaves bins in the data that the declaration does not have
    for item in ignored_constructs(work, builds):
        print(f"FAIL: Verilator left out part of a covergroup, so its bins are not the declared ones: {item}")
        ok = False

    seen = {group for group, _ in bins}
    for group, places in sorted(declared_covergroups().items()):
        where = ", ".join(sorted({path for path, _ in places}))
        if any(at_least for _, at_least in places):
            print(f"FAIL: covergroup {group} ({where}) sets at_least, which the coverage data does not hold")
            ok = False
        if group not in seen and not subset:
            print(f"FAIL: covergroup {group} ({where}) is in no run's data, because no run created it")
            ok = False

    waived = [rule for rule in rules if rule["files"] == "covergroup"]
    unhit = read_unhit()
    goals = 0
    hit = 0
    for (group, name), (hits, kind) in sorted(bins.items()):
        full = f"{group}.{name}"
        known = next((entry for entry in unhit if fnmatch.fnmatchcase(full, entry["what"])), None)
        if kind in NOT_GOALS:
            if kind == "illegal" and hits:
                print(f"FAIL: illegal bin {full} hit {hits} times")
                ok = False
            continue
        goals += 1
        status = ""
        if hits:
            hit += 1
            if known:
                known["hit"].append(full)
        else:
            rule = next((rule for rule in waived if fnmatch.fnmatchcase(full, rule["what"])), None)
            if rule:
                rule["used"] += 1
                status = f"  cannot occur: {rule['reason']}"
            elif known:
                known["used"] += 1
                status = f"  not hit, known issue: {known['reason']}"
            else:
                status = "  NOT HIT"
                ok = ok and subset
        print(f"bin {full:64} {hits:9}{status}")
    for entry in unhit:
        for full in entry["hit"]:
            print(f"{UNHIT.name} line {entry['line']} lists {full}, which the runs hit")
        if not entry["used"] and not entry["hit"]:
            print(f"{UNHIT.name} line {entry['line']} matches no bin: {entry['what']}")
    for (file, name), hits in sorted(users.items()):
        print(f"cover {name:62} {hits:9}{'' if hits else '  not hit'}")
    print(f"covergroup bins hit: {hit} of {goals}")
    if subset:
        print("bins left at 0 not judged, because only some runs were read")
    elif not goals:
        print("FAIL: the runs recorded no covergroup bin")
        ok = False
    return ok


REPORT_DIR = ROOT / "build"


def main():
    global REPORT_DIR
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--report-only", action="store_true", help="read the data of an earlier run")
    parser.add_argument("--reuse", action="store_true", help="keep the builds of an earlier run")
    parser.add_argument("runs", nargs="*",
                        help="only these runs (the report then skips missing units and judges no bin)")
    options = parser.parse_args()

    # Absolute, because the calibration tests write their truth files from inside dv/tb
    work = Path(options.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    REPORT_DIR = work
    start = time.monotonic()

    try:
        runs = RUNS + [top_run(name) for name in TOP_TESTS]
    except (ReadError, OSError) as error:
        print(f"FAIL: {error}")
        return 1
    unknown = set(options.runs) - {entry[0] for entry in runs}
    if unknown:
        print("FAIL: no such run: " + ", ".join(sorted(unknown)))
        return 1
    selected = [entry for entry in runs if not options.runs or entry[0] in options.runs]
    builds = sorted({entry[1] for entry in selected})
    if options.report_only:
        files = [work / f"{entry[0]}.dat" for entry in selected if (work / f"{entry[0]}.dat").exists()]
        failed = [f"no data of run {entry[0]}" for entry in selected if not (work / f"{entry[0]}.dat").exists()]
    else:
        results, failed = run_all(work, options.jobs, selected, options.reuse)
        files = sorted(results.values())
        print(f"runs done in {time.monotonic() - start:.0f} s on {options.jobs} jobs")

    try:
        rules = read_exclusions()
        points, bins, users = read_data(files)
        ok = report(points, bins, users, rules, bool(options.runs), work, builds)
    except (ReadError, OSError, UnicodeDecodeError) as error:
        print(f"FAIL: {error}")
        return 1

    if failed:
        print("FAIL: " + ", ".join(failed))
        return 1
    if not ok:
        print("FAIL")
        return 1
    print(f"PASS: coverage in {time.monotonic() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
