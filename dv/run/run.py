#!/usr/bin/env python3
"""Build one test suite, or run one cocotb test module, on the chosen simulator."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CONFIG_NAME = "sim.toml"


def read_config(suite: Path) -> dict:
    """A suite's sim.toml. Keys: toplevel, files (sources and .f lists, paths from the repository
    root), and optionally includes, defines, parameters, python_path, random_init (the module
    that starts from random two-state values) and verilator_public (a control file that says which
    signals VPI may read and write, in place of all of them)."""
    path = suite / CONFIG_NAME
    if not path.is_file():
        sys.exit(f"{suite}: no {CONFIG_NAME} naming the toplevel and its files")
    config = tomllib.loads(path.read_text())
    for key in ("toplevel", "files"):
        if key not in config:
            sys.exit(f"{path}: '{key}' is missing")
    override = os.environ.get("TB_TOPLEVEL")
    if override and suite.resolve() == (ROOT / "dv" / "tb").resolve():
        config["toplevel"] = override
    return config


def expand_filelist(path: Path) -> list[str]:
    """Words of a file list, with paths made absolute (a list names paths from the repository root)."""
    words = []
    tokens = iter(re.sub(r"//.*|#.*", "", path.read_text()).split())
    for token in tokens:
        if token in ("-f", "-F"):
            listed = next(tokens)
            base = path.parent if token == "-F" else ROOT
            words += expand_filelist(base / listed)
        elif token.startswith("+incdir+"):
            words += [f"+incdir+{ROOT / folder}" for folder in token[8:].split("+") if folder]
        elif token.startswith(("+", "-")):
            words.append(token)
        else:
            words.append(str(ROOT / token))
    return words


def source_args(config: dict) -> list[str]:
    """Sources as simulator words: file lists, files, include folders, defines, parameters."""
    words = []
    for include in config.get("includes", []):
        words.append(f"+incdir+{ROOT / include}")
    for name, value in config.get("defines", {}).items():
        words.append(f"+define+{name}={value}")
    for name in os.environ.get("EXTRA_DEFINES", "").split():
        words.append(f"+define+{name}")
    for name, value in config.get("parameters", {}).items():
        words.append(f"-G{name}={value}")
    for entry in config["files"]:
        path = ROOT / entry
        words += expand_filelist(path) if path.suffix == ".f" else [str(path)]
    return words


def test_env(config: dict, suite: Path, module: str, results: Path) -> dict:
    python_path = [suite, ROOT / "dv", ROOT / "dv" / "model"]
    python_path += [ROOT / entry for entry in config.get("python_path", [])]
    env = dict(os.environ)
    env.update(
        COCOTB_TEST_MODULES=module,
        COCOTB_TOPLEVEL=config["toplevel"],
        COCOTB_RESULTS_FILE=str(results),
        COCOTB_RANDOM_SEED=os.environ.get("SEED", "1"),
        PYTHONPATH=os.pathsep.join(str(path) for path in python_path),
    )
    if "random_init" in config:
        env["SIM_RANDOM_INIT"] = config["random_init"]
    env["SIM_DEFINES"] = " ".join(list(config.get("defines", {})) + os.environ.get("EXTRA_DEFINES", "").split())
    return env


def build_jobs() -> int:
    return int(os.environ.get("BUILD_JOBS") or os.cpu_count() or 1)


def verilator_runner(config: dict):
    import cocotb_tools.runner

    # The runner caps the C++ build at four jobs, which leaves the top level's build half idle
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = build_jobs()
    public = config.get("verilator_public")
    runner = narrow_public_runner() if public else cocotb_tools.runner.get_runner("verilator")
    args = ["--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
    args += ["--x-assign", "unique", "--x-initial", "unique"]
    if os.environ.get("LINE_COVERAGE") == "1":
        args += ["--coverage-line", "--coverage-user"]
        # Build time over run time. Small files and functions spread the C++ build over every
        # core and keep gcc out of its slow paths on huge functions, and -O1 is enough for runs
        # that are short next to the build.
        args += ["--output-split", "4000", "--output-split-cfuncs", "400"]
        args += ["--verilate-jobs", str(build_jobs()), "-CFLAGS", "-O1"]
        exclusions = ROOT / "dv" / "run" / "coverage_exclusions.vlt"
        if exclusions.is_file():
            args.append(str(exclusions))
    if public:
        args.append(str(ROOT / public))
    args += source_args(config)
    return runner, args


def narrow_public_runner():
    """The runner's build without --public-flat-rw, which the suite's control file replaces. Logic
    behind a signal that VPI may write is evaluated again at every step of the model, and with every
    signal writable that was most of the design."""
    import cocotb_tools.runner

    class NarrowPublic(cocotb_tools.runner.Verilator):
        def _build_command(self):
            commands = super()._build_command()
            commands[0] = [word for word in commands[0] if word != "--public-flat-rw"]
            return commands

    return NarrowPublic()


def build(suite: Path, out: Path) -> None:
    config = read_config(suite)
    out.mkdir(parents=True, exist_ok=True)
    if os.environ.get("SIM_COMMAND"):
        # The simulator compiles at each run, so only the config is checked here
        return
    runner, args = verilator_runner(config)
    runner.build(
        hdl_toplevel=config["toplevel"],
        build_args=args,
        build_dir=out / "sim_build",
        cwd=ROOT,
        timescale=("1ns", "1ps"),
    )


def test(test_file: Path, out: Path) -> int:
    suite = test_file.parent
    config = read_config(suite)
    module = test_file.stem
    out.mkdir(parents=True, exist_ok=True)
    results = out / "results.xml"
    results.unlink(missing_ok=True)
    (out / "coverage.dat").unlink(missing_ok=True)
    env = test_env(config, suite, module, results)

    command = os.environ.get("SIM_COMMAND")
    if command:
        arguments = out / "sources.f"
        arguments.write_text("\n".join(source_args(config)) + "\n")
        words = shlex.split(command) + [config["toplevel"], str(arguments)]
        if "/" in words[0] and not Path(words[0]).is_absolute():
            words[0] = str(ROOT / words[0])
        return subprocess.run(words, cwd=out, env=env).returncode

    runner, _ = verilator_runner(config)
    seed = env["COCOTB_RANDOM_SEED"]
    plusargs = [f"+verilator+seed+{seed}"]
    if "random_init" in config:
        plusargs.append("+verilator+rand+reset+2")
    # The runner hands its own module path to the simulator's Python
    sys.path[:0] = env["PYTHONPATH"].split(os.pathsep)
    runner.test(
        test_module=module,
        hdl_toplevel=config["toplevel"],
        hdl_toplevel_lang="verilog",
        build_dir=out.parent / "sim_build",
        test_dir=out,
        results_xml=str(results),
        seed=seed,
        plusargs=plusargs,
        extra_env={"SIM_DEFINES": env["SIM_DEFINES"]},
    )
    return 0


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("build", "test"))
    parser.add_argument("path", type=Path, help="suite folder (build) or test file (test)")
    parser.add_argument("out", type=Path, help="output folder")
    args = parser.parse_args()
    if args.step == "build":
        build(args.path, args.out.resolve())
        return 0
    return test(args.path.resolve(), args.out.resolve())


if __name__ == "__main__":
    sys.exit(main())
