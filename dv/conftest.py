# Test order and worker groups

from pathlib import Path

import pytest

DV_ROOT = Path(__file__).resolve().parent

# Folders whose tests start first, because their simulations and model runs take longest.
# Tests of other folders follow in collection order.
FIRST_FOLDERS = ("top", "units", "targets", "cut")


def folder_rank(item):
    try:
        folder = Path(item.fspath).resolve().relative_to(DV_ROOT).parts[0]
    except ValueError:
        return len(FIRST_FOLDERS)
    return FIRST_FOLDERS.index(folder) if folder in FIRST_FOLDERS else len(FIRST_FOLDERS)


def shared_fixtures(item):
    """Fixtures of this repository that item shares with other tests."""
    names = []
    for name in getattr(item, "fixturenames", ()):
        definitions = item._fixtureinfo.name2fixturedefs.get(name, ())
        for definition in definitions:
            if definition.scope == "function":
                continue
            try:
                Path(definition.func.__code__.co_filename).resolve().relative_to(DV_ROOT)
            except ValueError:
                continue
            names.append(name)
    return names


def group_by_fixture(items):
    """Tests that share a module or session fixture go to one worker, which runs it once."""
    parent = {}

    def root(name):
        while parent.setdefault(name, name) != name:
            name = parent[name]
        return name

    used = {}
    for item in items:
        names = shared_fixtures(item)
        if names:
            used[item] = names
            for name in names[1:]:
                parent[root(name)] = root(names[0])
    for item, names in used.items():
        if not any(item.iter_markers("xdist_group")):
            item.add_marker(pytest.mark.xdist_group(root(names[0])))


@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(config, items):
    group_by_fixture(items)
    items.sort(key=folder_rank)


def pytest_xdist_make_scheduler(config, log):
    """Give a worker its next group only when it is about to run out of tests."""
    from xdist.scheduler import LoadGroupScheduling

    class OnDemandScheduling(LoadGroupScheduling):
        # A worker runs a test once it holds the next one, so one test stays queued
        def _reschedule(self, node):
            if node.shutting_down:
                return
            if not self.workqueue:
                node.shutdown()
                return
            if self._pending_of(self.assigned_work[node]) > 1:
                return
            self._assign_work_unit(node)

    return OnDemandScheduling(config, log)
