"""Scene lookup in dv/tests/cases."""

import importlib.util
import os

CASE_DIR = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases"))


def names():
    return sorted(entry[:-3] for entry in os.listdir(CASE_DIR)
                  if entry.endswith(".py") and not entry.startswith("_"))


def module(name):
    path = os.path.join(CASE_DIR, name + ".py")
    if not os.path.isfile(path):
        raise SystemExit("no scene %s in %s" % (name, CASE_DIR))
    spec = importlib.util.spec_from_file_location("tncase_" + name, path)
    loaded = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(loaded)
    return loaded


def load(name, seed=0):
    return module(name).build(seed)


def plusargs(name):
    """Testbench plusargs that a scene asks for, as one line ("" when none)."""
    words = str(getattr(module(name), "PLUSARGS", "")).split()
    for word in words:
        if not word.startswith("+"):
            raise SystemExit("scene %s: plusarg %r does not start with +" % (name, word))
    return " ".join(words)


def summary(name):
    """First line of a scene's docstring."""
    text = (module(name).__doc__ or "").strip()
    return text.splitlines()[0] if text else ""


def derive(base, name, seed):
    """Another scene's content under a new name, for a scene that differs only in its plusargs."""
    scene = load(base, seed)
    scene.name = name
    return scene
