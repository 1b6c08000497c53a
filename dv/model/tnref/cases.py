"""Scene lookup in dv/tests/cases."""

import importlib.util
import os

CASE_DIR = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases"))


def names():
    return sorted(entry[:-3] for entry in os.listdir(CASE_DIR)
                  if entry.endswith(".py") and not entry.startswith("_"))


def load(name, seed=0):
    path = os.path.join(CASE_DIR, name + ".py")
    if not os.path.isfile(path):
        raise SystemExit("no scene %s in %s" % (name, CASE_DIR))
    spec = importlib.util.spec_from_file_location("tncase_" + name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.build(seed)
