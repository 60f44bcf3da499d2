# Test order and worker groups

import json
import os
import shutil
import tempfile
from pathlib import Path

import pytest

DV_ROOT = Path(__file__).resolve().parent
GROUPS_VARIABLE = "BDF_TEST_GROUPS"

# Tests start in this order of files and folders, because the simulations and model runs
# there take longest, and the large build of test_top.py is the longest of all. Tests of
# other folders follow in collection order.
FIRST = ("top/test_top.py", "top", "units", "targets", "cut")


def rank(item):
    try:
        path = Path(item.fspath).resolve().relative_to(DV_ROOT).as_posix()
    except ValueError:
        return len(FIRST)
    for index, prefix in enumerate(FIRST):
        if path == prefix or path.startswith(prefix + "/"):
            return index
    return len(FIRST)


def shared_fixtures(item):
    """Fixtures of this repository wider than one test that item uses."""
    names = []
    for name in getattr(item, "fixturenames", ()):
        for definition in item._fixtureinfo.name2fixturedefs.get(name, ()):
            if definition.scope == "function":
                continue
            try:
                Path(definition.func.__code__.co_filename).resolve().relative_to(DV_ROOT)
            except ValueError:
                continue
            names.append(name)
    return names


def worker_groups(items):
    """Group name of every test that must run on the same worker as others.

    Tests that share a module or session fixture form one group, so the fixture runs once,
    and an xdist_group mark names a group explicitly.
    """
    parent = {}

    def root(name):
        while parent.setdefault(name, name) != name:
            name = parent[name]
        return name

    named = {}
    for item in items:
        marks = [str(mark.args[0]) for mark in item.iter_markers("xdist_group") if mark.args]
        names = marks[:1] or shared_fixtures(item)
        if names:
            named[item.nodeid] = names
            for name in names[1:]:
                parent[root(name)] = root(names[0])
    return {nodeid: root(names[0]) for nodeid, names in named.items()}


def pytest_configure(config):
    # Give the workers a file for their groups, because pytest-xdist 3.8 cannot put the
    # group into the test ids of pytest 9 and its own loadgroup mode runs every test alone
    if getattr(config.option, "numprocesses", None) and not hasattr(config, "workerinput"):
        folder = tempfile.mkdtemp(prefix="bdf_groups_")
        config.bdf_groups_folder = folder
        os.environ[GROUPS_VARIABLE] = str(Path(folder) / "groups.json")


def pytest_unconfigure(config):
    folder = getattr(config, "bdf_groups_folder", None)
    if folder:
        shutil.rmtree(folder, ignore_errors=True)
        os.environ.pop(GROUPS_VARIABLE, None)


@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(config, items):
    items.sort(key=rank)

    # Write the groups from a worker, every worker collecting the same tests
    path = os.environ.get(GROUPS_VARIABLE)
    if path and hasattr(config, "workerinput"):
        partial = Path(f"{path}.{os.getpid()}")
        partial.write_text(json.dumps(worker_groups(items)))
        os.replace(partial, path)


def pytest_xdist_make_scheduler(config, log):
    """Send each group to one worker, and a worker its next group when it runs low."""
    if config.getvalue("dist") != "loadgroup":
        return None
    from xdist.scheduler import LoadScopeScheduling

    class GroupScheduling(LoadScopeScheduling):
        groups = None
        from_tail = {}

        def _split_scope(self, nodeid):
            if self.groups is None:
                self.groups = json.loads(Path(os.environ[GROUPS_VARIABLE]).read_text())
            return self.groups.get(nodeid, nodeid)

        # A worker runs a test only once it holds the next one, and that next one waits for
        # the whole of the running test. Give every worker the head and the tail of the
        # queue by turns, so that a long group waits only behind a short test.
        def _reschedule(self, node):
            if node.shutting_down:
                return
            if not self.workqueue:
                node.shutdown()
                return
            if self._pending_of(self.assigned_work[node]) > 1:
                return
            # The base class took the first group of every worker from the head
            from_tail = self.from_tail.get(node, True)
            if from_tail:
                self.workqueue.move_to_end(next(reversed(self.workqueue)), last=False)
            self.from_tail[node] = not from_tail
            self._assign_work_unit(node)

    return GroupScheduling(config, log)
