# Shared Verilator builds

import fcntl
import hashlib
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

TESTS_DIR = Path(__file__).resolve().parent
DV_DIR = TESTS_DIR.parent
ROOT = DV_DIR.parent
# MCB_SIM_BUILD moves the shared builds, for example to keep a second copy of one build apart
BUILD_ROOT = Path(os.environ.get("MCB_SIM_BUILD") or ROOT / "build" / "sim").resolve()
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

# Compile every generated C++ file on its own so the files spread over the make jobs. Verilator
# otherwise joins them into one group per job, and on a large testbench each group takes minutes.
# A one-job build keeps its single group, which saves the start-up of each compile.
SPLIT_ARGS = ["--output-groups", "0"]
PLUSARGS = ["+verilator+rand+reset+2", "+verilator+seed+7"]
INCLUDES = [ROOT / "rtl" / "include", ROOT / "rtl" / "common"]

# Test modules are imported by name inside the simulator
for folder in (str(TESTS_DIR), str(DV_DIR)):
    if folder not in sys.path:
        sys.path.insert(0, folder)

_builds = {}


class Build:
    def __init__(self, name, toplevel, runner, directory):
        self.name = name
        self.toplevel = toplevel
        self.runner = runner
        self.directory = directory


def pytest_collection_modifyitems(items):
    """Put the top-level cases first when pytest loads this module as a plugin (-p simbuild).

    Their shared build is the longest, so starting it at once keeps it off the end of the run.
    """
    items.sort(key=lambda item: not Path(item.nodeid.split("::")[0]).name.startswith("test_bridge_2s"))


def build_jobs():
    """Compile jobs per build: MCB_BUILD_JOBS, or every core this process may run on."""
    return int(os.environ.get("MCB_BUILD_JOBS") or len(os.sched_getaffinity(0)) or 1)


def options():
    """Verilator and C++ options, with the optimization levels taken from the environment.

    MCB_VERILATOR_OPT (for example -O0) and MCB_CXX_OPT (for example -O1) trade run time for build
    time, which pays off when a build runs only one or two tests.
    """
    arguments = BUILD_ARGS + (SPLIT_ARGS if build_jobs() > 1 else [])
    if os.environ.get("MCB_VERILATOR_OPT"):
        arguments += os.environ["MCB_VERILATOR_OPT"].split()
    if os.environ.get("MCB_CXX_OPT"):
        arguments += ["-CFLAGS", os.environ["MCB_CXX_OPT"]]
    return arguments


def fingerprint(toplevel, sources, includes, parameters, arguments):
    digest = hashlib.sha256()
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout
    digest.update(f"{toplevel}\n{version}\n{sorted(parameters.items())}\n{arguments}\n".encode())
    files = [Path(path) for path in sources]
    files += sorted(path for folder in includes for path in Path(folder).iterdir() if path.is_file())
    for path in files:
        digest.update(f"{path}\n".encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def top_ports_control(name, toplevel, probes=()):
    """A Verilator control file that gives VPI access to the top module's signals alone.

    Verilator otherwise keeps every signal of the design public for the --public-flat-rw that the
    cocotb runner passes, which stops it from inlining and pruning and roughly doubles the C++.
    probes names (module, signal) pairs below the top that tests read, such as checker cover points.
    """
    control = BUILD_ROOT / f"{name}_ports.vlt"
    text = f'`verilator_config\npublic_flat_rw -module "{toplevel}" -var "*"\n'
    text += "".join(f'public_flat_rd -module "{module}" -var "{signal}"\n' for module, signal in probes)
    if not control.exists() or control.read_text() != text:
        # Replace the file whole, as another worker may be reading it
        scratch = control.with_name(f"{control.name}.{os.getpid()}")
        scratch.write_text(text)
        os.replace(scratch, control)
    return control


def build(name, toplevel, sources, includes=INCLUDES, parameters=None, top_ports_only=False, extra_arguments=(),
          probes=(), defines=None):
    """Build a testbench once for every pytest worker and every test file that names it.

    The first worker to take the lock builds into build/sim/<name>, and the others wait for it. The
    build is keyed on the source list and contents, includes, parameters and options, so a change to
    any of them rebuilds. A failed build fails the other callers of the same pytest run at once.
    top_ports_only limits VPI access to the top module and the probes (module, signal) below it,
    extra_arguments go to Verilator after the shared options, and defines are Verilog macros.
    """
    if name in _builds:
        return _builds[name]
    from cocotb_tools import runner as cocotb_runner

    parameters = dict(parameters or {})
    defines = dict(defines or {})
    sources = list(dict.fromkeys(Path(path) for path in sources))
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"{name}: missing sources {missing}"
    arguments = options() + list(extra_arguments)
    BUILD_ROOT.mkdir(parents=True, exist_ok=True)
    keyed = list(sources)
    if top_ports_only:
        control = top_ports_control(name, toplevel, probes)
        arguments += ["--no-public-flat-rw", str(control)]
        keyed.append(control)
    macros = [f"+define+{macro}={value}" for macro, value in sorted(defines.items())]
    key = fingerprint(toplevel, keyed, includes, parameters, arguments + macros)
    session = os.environ.get("PYTEST_XDIST_TESTRUNUID") or str(os.getpid())
    directory = BUILD_ROOT / name
    stamp = directory / "build.key"
    failed = directory / "build.failed"
    runner = cocotb_runner.get_runner("verilator")

    # Build under the lock unless a build with this key is in place
    with open(BUILD_ROOT / f"{name}.lock", "w") as lock:
        print(f"{name}: waiting for the build lock")
        fcntl.flock(lock, fcntl.LOCK_EX)
        if failed.exists() and failed.read_text() == f"{key} {session}":
            pytest.fail(f"{name}: the build failed in an earlier test, see that test's output")
        if stamp.exists() and stamp.read_text() == key:
            print(f"{name}: using the build in {directory}")
        else:
            print(f"{name}: building {len(sources)} sources into {directory} with {build_jobs()} jobs")
            stamp.unlink(missing_ok=True)
            failed.unlink(missing_ok=True)
            cocotb_runner.MAX_PARALLEL_BUILD_JOBS = build_jobs()
            try:
                runner.build(
                    sources=sources,
                    includes=includes,
                    hdl_toplevel=toplevel,
                    parameters=parameters,
                    defines=defines,
                    build_dir=directory,
                    build_args=arguments + ["-j", str(build_jobs())],
                    timescale=("1ns", "1ps"),
                    always=True,
                )
            except BaseException:
                directory.mkdir(parents=True, exist_ok=True)
                failed.write_text(f"{key} {session}")
                raise
            stamp.write_text(key)
    _builds[name] = Build(name, toplevel, runner, directory)
    return _builds[name]


class KnownFailure:
    """A case that fails on the design today: its reason, as listed in the README's known issues, and a
    regular expression that its failure must match.

    The pattern is searched, with ^ and $ matching at each line, in the failure report of the run (see
    failure_report). It must name both the checker or assertion that ends the run and the point it
    names, such as the instance, line, simulation time or edge. A case that ends in any other way, or
    that passes, fails the run.
    """

    def __init__(self, reason, pattern):
        if not isinstance(reason, str) or not reason.strip():
            raise TypeError("a known failure needs a reason")
        if not isinstance(pattern, str) or not pattern.strip():
            raise TypeError(f"known failure '{reason}' has no pattern to match its failure")
        self.reason = reason
        self.pattern = re.compile(pattern, re.MULTILINE)
        if self.pattern.search(""):
            raise ValueError(f"known failure '{reason}' has a pattern that matches any failure: {pattern!r}")

    def __repr__(self):
        return f"KnownFailure({self.reason!r}, {self.pattern.pattern!r})"


# A line of sim.log that reports an error: a Verilator message or a cocotb record at ERROR or above
ERROR_LINE = re.compile(r"%Error|%Fatal|^\s*\S+\s+(ERROR|CRITICAL)\s")


def failure_report(cases, log):
    """What a failed run reports, one item a line: the first error line of its sim.log, then the kind and
    message of every failure and error in its results.xml."""
    lines = []
    if log.exists():
        with open(log, errors="replace") as text:
            first = next((line.strip() for line in text if ERROR_LINE.search(line)), None)
        if first:
            lines.append(first)
    for case in cases:
        for element in case.findall("failure") + case.findall("error"):
            lines.append(f"{element.get('type') or element.tag}: {element.get('message') or ''}".strip())
    return "\n".join(lines)


def run(build, test_module, testcase, label=None, extra_env=None, plusargs=PLUSARGS, seed=None, known_failure=None):
    """Run one cocotb test from a shared build, in its own folder with its own results and log.

    A testcase of None runs every test of the module, and then label names the folder. known_failure,
    a KnownFailure, makes the case an expected failure: it is reported as xfailed only when its failure
    report matches the pattern, and it fails when it passes or fails in another way.
    """
    if known_failure is not None and not isinstance(known_failure, KnownFailure):
        raise TypeError(f"{testcase}: a known failure must be a KnownFailure with a pattern, not {known_failure!r}")
    label = label or testcase

    # Select one guarded mutant of a mutants copy; selector 0 runs the unchanged design
    mutant = os.environ.get("MCB_MUTANT")
    if mutant:
        plusargs = list(plusargs) + [f"+mcb_mutant={int(mutant)}"]
        label = f"{label}-mutant{int(mutant)}"
    folder = build.directory.parent / f"{build.name}.runs" / test_module / label
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    log = folder / "sim.log"
    results.unlink(missing_ok=True)
    print(f"{build.name}: running {test_module} {label}, log in {log}")
    try:
        build.runner.test(
            hdl_toplevel=build.toplevel,
            hdl_toplevel_lang="verilog",
            test_module=test_module,
            test_dir=folder,
            build_dir=build.directory,
            testcase=[testcase] if testcase else None,
            plusargs=plusargs,
            seed=seed,
            extra_env=extra_env or {},
            results_xml=str(results),
            log_file=log,
        )
    except (RuntimeError, SystemExit) as failure:
        print(f"{build.name}: {label}: simulator reported failure ({failure})")
    assert results.exists(), f"{label} wrote no results; see {log}"
    cases = ElementTree.parse(results).findall(".//testcase")
    assert cases, f"{label} ran no test case; see {log}"
    failed = [case for case in cases if case.find("failure") is not None or case.find("error") is not None]
    if known_failure is None:
        assert not failed, f"{label} failed; see {log}"
        print(f"{build.name}: {label} passed")
        return

    # Match a known failure on what the run reports
    if not failed:
        pytest.fail(f"{label} passed but is listed as a known failure ({known_failure.reason}); remove its entry",
                    pytrace=False)
    report = failure_report(failed, log)
    print(f"{build.name}: {label} failed with\n{report}")
    if not known_failure.pattern.search(report):
        pytest.fail(f"{label} failed in a way its known failure does not match; the pattern "
                    f"{known_failure.pattern.pattern!r} is not found in\n{report}\nsee {log}", pytrace=False)
    print(f"{build.name}: {label} failed as known")
    pytest.xfail(known_failure.reason)


def file_list(path):
    """Sources and include folders of a .f file, paths relative to the repository root."""
    sources, includes = [], []
    for raw in path.read_text().splitlines():
        text = raw.split("//")[0].split("#")[0].strip()
        if not text:
            continue
        if text.startswith("+incdir+"):
            includes += [ROOT / part for part in text[len("+incdir+"):].split("+") if part]
        elif text.startswith("-f "):
            more_sources, more_includes = file_list(ROOT / text[3:].strip())
            sources += more_sources
            includes += more_includes
        elif not text.startswith("-"):
            sources.append(ROOT / text if (ROOT / text).exists() else path.parent / text)
    return sources, includes


def bridge_sources(build_name):
    """Sources and include folders of a bridge testbench: the build's file list, top, simulation models,
    checkers and testbench top."""
    top = ROOT / "rtl" / f"mcb_bridge_{build_name}.v"
    sources, includes = file_list(ROOT / "rtl" / f"mcb_{build_name}.f")
    if top not in sources:
        sources.append(top)
    sources += sorted((ROOT / "rtl" / "common" / "sim").glob("*.v"))
    sources += sorted((ROOT / "dv" / "sva").glob("*.sv"))
    sources.append(ROOT / "dv" / "tb" / f"mcb_bridge_{build_name}_tb.sv")
    return sources, list(dict.fromkeys(includes + INCLUDES))


def bridge_2s_sizes():
    """Size parameters of a reduced 2S build from MCB_2S_PARAMS, NAME=VALUE pairs such as the layout sizes."""
    return dict(item.split("=", 1) for item in os.environ.get("MCB_2S_PARAMS", "").split())


def bridge_2s():
    """The 2S testbench, shared by every top-level test file, at full size or at the sizes of MCB_2S_PARAMS."""
    sources, includes = bridge_sources("2s")
    sizes = bridge_2s_sizes()
    # Keep each module in its own class, which cuts the generated C++ by about a third
    return build("bridge_2s_sized" if sizes else "bridge_2s", "mcb_bridge_2s_tb", sources, includes, parameters=sizes,
                 top_ports_only=True, extra_arguments=["-fno-inline"], probes=BRIDGE_2S_PROBES)


# Snoop-engine checker signals that the wake-up cases count, the back-invalidation checker's counts of
# back-invalidations taken after a clear of their victim, and the closed-set checker's held entries and wakes
BRIDGE_2S_PROBES = tuple(("mcb_snoop_engine_sva", signal)
                         for signal in ("busy_wake_due", "take_wake_due", "se_snp_in_valid", "take_count_q")) + (
    ("mcb_bridge_backinv_sva", "cleared_takes_q"), ("mcb_bridge_backinv_sva", "cleared_offers_q")) + tuple(
    ("mcb_in_proxy_accept_sva", signal) for signal in ("ent_set_wait", "set_wake"))


# Filter size of the shared builds. Stress cases keep back-invalidations running by putting their
# lines into a few sets of it rather than by building a smaller filter.
FILTER_SETS = int(bridge_2s_sizes().get("FILTER_SETS", 4096))


def known_failure_of(name, seed, known_failures, seeds=None):
    """The KnownFailure of one case, or None.

    known_failures maps a test name to a KnownFailure, which holds for every seed it runs with, or to
    a mapping from seed to KnownFailure, so that the passing seeds of a test run as ordinary cases.
    Any other entry, such as a reason without a pattern, is refused.
    """
    entry = known_failures.get(name)
    if isinstance(entry, dict):
        unknown = sorted(set(entry) - set((seeds or {}).get(name, (1,))))
        assert not unknown, f"{name}: known failures name seeds it does not run: {unknown}"
        entry = entry.get(seed)
    if entry is not None and not isinstance(entry, KnownFailure):
        raise TypeError(f"{name}: a known failure must be a KnownFailure with a pattern, not {entry!r}")
    return entry


def top_level_cases(make_build, test_module, names, seeds=None, known_failures=None):
    """A pytest function with one case per cocotb test of a top-level test file, run on make_build().

    seeds maps a test name to the MCB_SEED values it runs with, one case each; other tests run once
    with seed 1. known_failures maps a test name to its KnownFailure, or to a mapping from seed to
    KnownFailure (see known_failure_of).
    """
    seeds = seeds or {}
    known_failures = known_failures or {}
    unknown = sorted(set(known_failures) - set(names))
    assert not unknown, f"{test_module}: known failures name no test: {unknown}"
    cases = []
    for name in names:
        for seed in seeds.get(name, (1,)):
            label = f"{name}-seed{seed}" if name in seeds else name
            cases.append(pytest.param(name, seed, known_failure_of(name, seed, known_failures, seeds), id=label))

    @pytest.mark.parametrize("name,seed,known_failure", cases)
    def cases_of_file(name, seed, known_failure):
        label = f"{name}_seed{seed}" if name in seeds else name
        run(make_build(), test_module, name, label, extra_env={"MCB_SEED": str(seed)}, known_failure=known_failure)

    return cases_of_file


def bridge_2s_cases(test_module, names, seeds=None, known_failures=None):
    """Top-level cases on the shared 2S build."""
    return top_level_cases(bridge_2s, test_module, names, seeds, known_failures)


def bridge_4s():
    """The 4S testbench of four fully connected sockets, shared by every 4S test file.

    The top has no filter-size parameter, so every socket carries the full 4,096-set filter.
    """
    sources, includes = bridge_sources("4s")
    return build("bridge_4s", "mcb_bridge_4s_tb", sources, includes, extra_arguments=["-fno-inline"])


def bridge_4s_cases(test_module, names, seeds=None, known_failures=None):
    """Top-level cases on the shared 4S build."""
    return top_level_cases(bridge_4s, test_module, names, seeds, known_failures)

