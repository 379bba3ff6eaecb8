#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import unittest

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv/tests/cases/unit_params")
DIFFERENCE = re.compile(r"^(\S+) (\S+) (\S+): instance (.*), default (.*)$")
LITERAL = re.compile(r"^(?:(\d+)?'[sS]?([dDhHbBoO])([0-9a-fA-F_]+)|(\d+))$")
NESTED_LAYOUT = re.compile(r"^u_meta_cache\.g_bank\[(\d+)\]\.u_bank\.u_layout_stage\.u_layout$")

settings = argparse.Namespace(script=None, build=None, units=[], timeout=600)


def edit(path, old, new):
    with open(path) as handle:
        text = handle.read()
    found = text.count(old)
    if found != 1:
        raise AssertionError("%s: the edit needs exactly one %r, found %d" % (path, old, found))
    with open(path, "w") as handle:
        handle.write(text.replace(old, new))


def number(text):
    match = LITERAL.match(text.strip())
    if not match:
        raise AssertionError("not a parameter value that the test can read: %r" % text)
    if match.group(4):
        return int(match.group(4))
    base = {"d": 10, "h": 16, "b": 2, "o": 8}[match.group(2).lower()]
    return int(match.group(3).replace("_", ""), base)


def local_path(path):
    for prefix in ("imc_top.", "imc_top/"):
        if path.startswith(prefix):
            path = path[len(prefix):]
    return path.replace("/", ".")


class Result:
    def __init__(self, run):
        self.code = run.returncode
        self.stdout = run.stdout
        self.stderr = run.stderr
        self.differences = []
        for line in run.stdout.splitlines():
            match = DIFFERENCE.match(line.strip())
            if match:
                unit, path, param, instance, default = match.groups()
                self.differences.append((unit, local_path(path), param, instance.strip(),
                                         default.strip()))

    def __str__(self):
        return "exit %d\n--- stdout\n%s--- stderr\n%s" % (self.code, self.stdout, self.stderr)


class UnitParamsTest(unittest.TestCase):

    def setUp(self):
        if not os.path.isfile(settings.script):
            self.fail("script not found: %s" % settings.script)
        self.work = os.path.join(settings.build, self._testMethodName)
        shutil.rmtree(self.work, ignore_errors=True)
        os.makedirs(self.work)

    def copy_design(self):
        tree = os.path.join(self.work, "tree")
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))

        # absolute paths, so the copy is read wherever the script runs slang from
        filelist = os.path.join(tree, "rtl/imc.f")
        with open(filelist) as handle:
            entries = [line.strip() for line in handle if line.strip()]
        with open(filelist, "w") as handle:
            for entry in entries:
                handle.write(os.path.join(tree, entry) + "\n")
        return tree

    def check(self, units, tree=None, path=None):
        command = [sys.executable, settings.script]
        if tree:
            command += ["--top", "imc_top", "-f", os.path.join(tree, "rtl/imc.f")]
        env = dict(os.environ)
        if path is not None:
            env["PATH"] = path
        run = subprocess.run(command + units, cwd=tree or ROOT, env=env, capture_output=True,
                             text=True, timeout=settings.timeout)
        result = Result(run)
        with open(os.path.join(self.work, "check.log"), "a") as handle:
            handle.write("$ %s\n%s\n" % (" ".join(command + units), result))
        self.assertNotIn("Traceback", result.stderr, result)
        return result

    def assert_agree(self, result, units):
        self.assertEqual(result.code, 0, result)
        self.assertEqual(result.differences, [], result)
        named = {line.split()[0].rstrip(":") for line in result.stdout.splitlines() if line.split()}
        for unit in units:
            self.assertIn(unit, named, "no line for %s\n%s" % (unit, result))

    def assert_differ(self, result, unit, paths, param):
        """Every difference is on the unit at one of paths, and each path reports param."""
        self.assertEqual(result.code, 1, result)
        self.assertTrue(result.differences, result)
        reported = {}
        for found_unit, found_path, found_param, instance, default in result.differences:
            self.assertEqual(found_unit, unit, result)
            self.assertIn(found_path, paths, result)
            if found_param == param:
                reported[found_path] = (instance, default)
        self.assertEqual(set(reported), set(paths), "%s not reported on every instance\n%s" % (
            param, result))
        return reported

    def assert_undecided(self, result):
        self.assertEqual(result.code, 2, result)
        self.assertEqual(result.differences, [], result)

    # the tree as it is

    def test_tree_agrees(self):
        self.assertTrue(settings.units, "no units given")
        self.assert_agree(self.check(settings.units), settings.units)

    def test_copy_agrees(self):
        tree = self.copy_design()
        self.assert_agree(self.check(settings.units, tree), settings.units)

    # value parameters

    def test_mem_port_host_inflight_default(self):
        tree = self.copy_design()
        edit(os.path.join(tree, "rtl/imc_mem_port.sv"),
             "parameter int unsigned HOST_INFLIGHT = imc_pkg::rd_ops_in_flight(CFG)",
             "parameter int unsigned HOST_INFLIGHT = 1")
        reported = self.assert_differ(self.check(["imc_mem_port"], tree), "imc_mem_port",
                                      {"u_mem_port"}, "HOST_INFLIGHT")
        instance, default = reported["u_mem_port"]
        self.assertEqual(number(default), 1)
        self.assertNotEqual(number(instance), 1)

    def test_realloc_local_inflight_instance(self):
        tree = self.copy_design()
        edit(os.path.join(tree, "rtl/imc_top.sv"), ".LOCAL_INFLIGHT(RD_INFLIGHT)",
             ".LOCAL_INFLIGHT(2)")
        reported = self.assert_differ(self.check(["imc_realloc"], tree), "imc_realloc",
                                      {"u_realloc"}, "LOCAL_INFLIGHT")
        instance, default = reported["u_realloc"]
        self.assertEqual(number(instance), 2)
        self.assertNotEqual(number(default), 2)

    # type parameters

    def test_rmw_done_type_instance(self):
        # same fields and width in another order, so only the type itself differs
        tree = self.copy_design()
        edit(os.path.join(tree, "rtl/imc_pkg.sv"), "  } rmw_done_t;\n",
             "  } rmw_done_t;\n\n"
             "  typedef struct packed {\n"
             "    logic [DATA_W-1:0] data;\n"
             "    logic err;\n"
             "    logic [WR_TRK_W-1:0] trk;\n"
             "  } rmw_done_reordered_t;\n")
        edit(os.path.join(tree, "rtl/imc_top.sv"),
             "  imc_rmw #(\n    .CFG(CFG)\n  ) u_rmw (",
             "  imc_rmw #(\n    .CFG(CFG),\n    .done_t(rmw_done_reordered_t)\n  ) u_rmw (")
        reported = self.assert_differ(self.check(["imc_rmw"], tree), "imc_rmw", {"u_rmw"},
                                      "done_t")
        instance, default = reported["u_rmw"]
        self.assertNotEqual(instance, default)

    # configuration

    def test_nested_layout_cfg_instance(self):
        # imc_layout stops elaboration on other stage counts, so a field it does not read is changed
        tree = self.copy_design()
        edit(os.path.join(tree, "rtl/imc_meta_layout.sv"),
             "  imc_layout #(\n    .CFG(CFG)\n  ) u_layout (",
             "  function automatic imc_cfg_t longer_burst(input imc_cfg_t cfg);\n"
             "    imc_cfg_t longer = cfg;\n"
             "    longer.ptr_burst = 2 * cfg.ptr_burst;\n"
             "    return longer;\n"
             "  endfunction\n\n"
             "  localparam imc_cfg_t LAYOUT_CFG = longer_burst(CFG);\n\n"
             "  imc_layout #(\n    .CFG(LAYOUT_CFG)\n  ) u_layout (")
        result = self.check(["imc_layout"], tree)
        self.assertEqual(result.code, 1, result)
        paths = {path for _, path, _, _, _ in result.differences}
        banks = []
        for path in paths:
            match = NESTED_LAYOUT.match(path)
            self.assertTrue(match, "not the layout inside a metadata bank: %s\n%s" % (path, result))
            banks.append(int(match.group(1)))
        self.assertTrue(banks, result)
        self.assertEqual(sorted(banks), list(range(len(banks))), result)
        reported = self.assert_differ(result, "imc_layout", paths, "CFG")
        for instance, default in reported.values():
            self.assertNotEqual(instance, default)

    def test_csr_cfg_default_one_field(self):
        # a field that imc_csr never reads, so nothing but the value tells the two apart
        tree = self.copy_design()
        edit(os.path.join(tree, "rtl/imc_pkg.sv"), "  } imc_cfg_t;\n",
             "  } imc_cfg_t;\n\n"
             "  function automatic imc_cfg_t one_more_scan_stage(input imc_cfg_t cfg);\n"
             "    imc_cfg_t changed = cfg;\n"
             "    changed.scan_stages = cfg.scan_stages + 1;\n"
             "    return changed;\n"
             "  endfunction\n")
        edit(os.path.join(tree, "rtl/imc_csr.sv"), "parameter imc_cfg_t CFG = IMC_CFG,",
             "parameter imc_cfg_t CFG = one_more_scan_stage(IMC_CFG),")
        reported = self.assert_differ(self.check(["imc_csr"], tree), "imc_csr", {"u_csr"},
                                      "CFG")
        instance, default = reported["u_csr"]
        self.assertNotEqual(instance, default)

    # cannot decide

    def test_unit_without_instance(self):
        tree = self.copy_design()
        shutil.copy(os.path.join(CASES, "imc_spare.sv"), os.path.join(tree, "rtl"))
        with open(os.path.join(tree, "rtl/imc.f"), "a") as handle:
            handle.write(os.path.join(tree, "rtl/imc_spare.sv") + "\n")
        self.assert_undecided(self.check(["imc_spare"], tree))
        self.assert_undecided(self.check(["imc_rmw", "imc_spare"], tree))

    def test_unit_unknown(self):
        tree = self.copy_design()
        self.assert_undecided(self.check(["imc_absent"], tree))

    def test_slang_missing(self):
        tree = self.copy_design()
        kept = [folder for folder in os.environ.get("PATH", "").split(os.pathsep)
                if folder and not os.access(os.path.join(folder, "slang"), os.X_OK)]
        self.assertIsNone(shutil.which("slang", path=os.pathsep.join(kept)))
        self.assert_undecided(self.check(["imc_rmw"], tree, os.pathsep.join(kept)))

    def test_slang_fails(self):
        tree = self.copy_design()
        edit(os.path.join(tree, "rtl/imc_top.sv"), ".HOST_INFLIGHT(RD_INFLIGHT)",
             ".HOST_INFLIGHT(RD_INFLIGHT_UNDECLARED)")
        self.assert_undecided(self.check(["imc_mem_port"], tree))

    def test_slang_json_unreadable(self):
        tree = self.copy_design()
        fake = os.path.join(self.work, "bin")
        os.makedirs(fake)
        shutil.copy(os.path.join(CASES, "bad_json/slang"), fake)
        os.chmod(os.path.join(fake, "slang"), 0o755)
        path = fake + os.pathsep + os.environ.get("PATH", "")
        self.assert_undecided(self.check(["imc_rmw"], tree, path))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--script", default=os.path.join(ROOT, "syn/unit_params.py"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build/unit-params-test"))
    parser.add_argument("--units", nargs="+", default=[])
    parser.add_argument("--timeout", type=int, default=600)
    args, rest = parser.parse_known_args()
    settings.script = os.path.abspath(args.script)
    settings.build = os.path.abspath(args.build)
    settings.units = args.units
    settings.timeout = args.timeout
    unittest.main(argv=[sys.argv[0]] + rest, verbosity=2)


if __name__ == "__main__":
    main()
